// Radix-2 single-path delay feedback stage across all transform lanes.
module pdsp_cdc_sdf
  import pdsp_cdc_pkg::*;
#(
    parameter int PAR       = 64,
    parameter int DELAY     = 8,
    parameter int SLOT_BITS = 4,
    parameter bit DIT       = 1'b0,  // twiddle before the butterfly
    parameter bit INVERSE   = 1'b0,
    parameter bit SHIFT     = 1'b0
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic [SLOT_BITS-1:0] i_slot,
    input  cpx_t [      PAR-1:0] i_data,
    output logic                 o_valid,
    output logic [SLOT_BITS-1:0] o_slot,
    output cpx_t [      PAR-1:0] o_data
);

  localparam int INDEX_W = DELAY > 1 ? $clog2(DELAY) : 1;
  localparam int MUL_DEPTH = 2;

  // TWIDDLE INDEX
  // Position DELAY + m of a group of 2*DELAY takes exp(-j*pi*m/DELAY), the first half takes 1.
  function automatic logic [INDEX_W-1:0] twiddle_index(input logic [SLOT_BITS-1:0] slot);
    if (DELAY == 1 || (int'(slot) & DELAY) == 0) return '0;
    return INDEX_W'(int'(slot) & (DELAY - 1));
  endfunction

  // CONTROL
  // The same two-clock multiply sits before the butterfly (DIT) or after it (DIF).
  logic mul_valid;
  logic [SLOT_BITS-1:0] mul_slot;
  logic [MUL_DEPTH-1:0] mul_valid_r;
  logic [MUL_DEPTH-1:0][SLOT_BITS-1:0] mul_slot_r;
  twiddle_t [DELAY-1:0] table_w;
  twiddle_t mul_w;

  for (genvar m = 0; m < DELAY; m++) begin : g_table
    localparam twiddle_t W = twiddle(m, 2 * DELAY, INVERSE);
    assign table_w[m] = W;
  end

  assign mul_w = table_w[twiddle_index(mul_slot)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mul_valid_r <= '0;
    else mul_valid_r <= {mul_valid_r[MUL_DEPTH-2:0], mul_valid};
    mul_slot_r <= {mul_slot_r[MUL_DEPTH-2:0], mul_slot};
  end

  // The line runs every clock, so a block's last differences leave in the clocks after it.
  logic bf_valid;
  logic [SLOT_BITS-1:0] bf_slot;
  logic [DELAY-1:0] line_valid_r;
  logic [DELAY-1:0][SLOT_BITS-1:0] line_slot_r;
  logic second;
  logic out_valid_r;
  logic [SLOT_BITS-1:0] out_slot_r;

  assign second = bf_valid && ((int'(bf_slot) & DELAY) != 0);

  if (DELAY == 1) begin : g_line_one
    always_ff @(posedge i_clk) begin
      line_slot_r[0] <= bf_slot;
      if (!i_rst_n) line_valid_r <= '0;
      else line_valid_r[0] <= bf_valid;
    end
  end else begin : g_line
    always_ff @(posedge i_clk) begin
      line_slot_r <= {line_slot_r[DELAY-2:0], bf_slot};
      if (!i_rst_n) line_valid_r <= '0;
      else line_valid_r <= {line_valid_r[DELAY-2:0], bf_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    out_slot_r <= line_slot_r[DELAY-1];
    if (!i_rst_n) out_valid_r <= 1'b0;
    else out_valid_r <= line_valid_r[DELAY-1];
  end

  if (DIT) begin : g_dit
    assign mul_valid = i_valid;
    assign mul_slot  = i_slot;
    assign bf_valid  = mul_valid_r[MUL_DEPTH-1];
    assign bf_slot   = mul_slot_r[MUL_DEPTH-1];
    assign o_valid   = out_valid_r;
    assign o_slot    = out_slot_r;
  end else begin : g_dif
    assign bf_valid  = i_valid;
    assign bf_slot   = i_slot;
    assign mul_valid = out_valid_r;
    assign mul_slot  = out_slot_r;
    assign o_valid   = mul_valid_r[MUL_DEPTH-1];
    assign o_slot    = mul_slot_r[MUL_DEPTH-1];
  end

  // LANES
  for (genvar p = 0; p < PAR; p++) begin : g_lane
    pdsp_cdc_sdf_lane #(
        .DELAY  (DELAY),
        .DIT    (DIT),
        .INVERSE(INVERSE),
        .SHIFT  (SHIFT)
    ) u_lane (
        .i_clk    (i_clk),
        .i_second (second),
        .i_twiddle(mul_w),
        .i_data   (i_data[p]),
        .o_data   (o_data[p])
    );
  end

  // ASSERTIONS
  initial assert (DELAY >= 1 && (DELAY & (DELAY - 1)) == 0);

  // A block is a whole number of butterfly groups, so a second-half sample always has its partner.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !second || line_valid_r[DELAY-1]);

endmodule
