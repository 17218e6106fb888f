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

  // MULTIPLY STAGE
  // The same two-clock multiply sits before the butterfly (DIT) or after it (DIF). With at
  // most two table entries every twiddle is 1 or -j, and the product is exact in the first
  // clock, so no multiplier is built.
  localparam bit TRIVIAL = DELAY <= 2;

  logic mul_valid;
  logic [SLOT_BITS-1:0] mul_slot;
  cpx_t [PAR-1:0] mul_data;
  cpx_t [PAR-1:0] mul_out_r;
  logic [MUL_DEPTH-1:0] mul_valid_r;
  logic [MUL_DEPTH-1:0][SLOT_BITS-1:0] mul_slot_r;

  if (TRIVIAL) begin : g_trivial
    logic rotate;
    cpx_t [PAR-1:0] rotated_r;

    assign rotate = DELAY == 2 && twiddle_index(mul_slot) != '0;

    always_ff @(posedge i_clk) begin
      for (int p = 0; p < PAR; p++) begin
        rotated_r[p] <= rotate ? quarter_turn(mul_data[p], INVERSE) : mul_data[p];
      end
      mul_out_r <= rotated_r;
    end
  end else begin : g_multiply
    twiddle_t [DELAY-1:0] table_w;
    twiddle_t mul_w;

    for (genvar m = 0; m < DELAY; m++) begin : g_table
      localparam twiddle_t W = twiddle(m, 2 * DELAY, INVERSE);
      assign table_w[m] = W;
    end

    assign mul_w = table_w[twiddle_index(mul_slot)];

    for (genvar p = 0; p < PAR; p++) begin : g_lane
      pdsp_cdc_cmul u_cmul (
          .i_clk    (i_clk),
          .i_a      (mul_data[p]),
          .i_b_re   (mul_w.re),
          .i_b_im   (mul_w.im),
          .o_product(mul_out_r[p])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mul_valid_r <= '0;
    else mul_valid_r <= {mul_valid_r[MUL_DEPTH-2:0], mul_valid};
    mul_slot_r <= {mul_slot_r[MUL_DEPTH-2:0], mul_slot};
  end

  // DELAY LINE AND BUTTERFLY
  // The line runs every clock, so a block's last differences leave in the clocks after it.
  logic bf_valid;
  logic [SLOT_BITS-1:0] bf_slot;
  cpx_t [PAR-1:0] bf_data;
  cpx_t [DELAY-1:0][PAR-1:0] line_r;
  logic [DELAY-1:0] line_valid_r;
  logic [DELAY-1:0][SLOT_BITS-1:0] line_slot_r;
  logic second;
  logic out_valid_r;
  logic [SLOT_BITS-1:0] out_slot_r;
  cpx_t [PAR-1:0] out_r;

  assign second = bf_valid && ((int'(bf_slot) & DELAY) != 0);

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAR; p++) begin
      if (second) begin
        line_r[0][p] <= butterfly(line_r[DELAY-1][p], bf_data[p], 1'b1, SHIFT);
        out_r[p] <= butterfly(line_r[DELAY-1][p], bf_data[p], 1'b0, SHIFT);
      end else begin
        line_r[0][p] <= bf_data[p];
        out_r[p] <= line_r[DELAY-1][p];
      end
    end
  end

  if (DELAY == 1) begin : g_line_one
    always_ff @(posedge i_clk) begin
      line_slot_r[0] <= bf_slot;
      if (!i_rst_n) line_valid_r <= '0;
      else line_valid_r[0] <= bf_valid;
    end
  end else begin : g_line
    always_ff @(posedge i_clk) begin
      line_r[DELAY-1:1] <= line_r[DELAY-2:0];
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

  // ORDER
  if (DIT) begin : g_dit
    assign mul_valid = i_valid;
    assign mul_slot  = i_slot;
    assign bf_valid  = mul_valid_r[MUL_DEPTH-1];
    assign bf_slot   = mul_slot_r[MUL_DEPTH-1];
    assign o_valid   = out_valid_r;
    assign o_slot    = out_slot_r;

    for (genvar p = 0; p < PAR; p++) begin : g_lane
      assign mul_data[p] = i_data[p];
      assign bf_data[p]  = mul_out_r[p];
      assign o_data[p]   = out_r[p];
    end
  end else begin : g_dif
    assign bf_valid  = i_valid;
    assign bf_slot   = i_slot;
    assign mul_valid = out_valid_r;
    assign mul_slot  = out_slot_r;
    assign o_valid   = mul_valid_r[MUL_DEPTH-1];
    assign o_slot    = mul_slot_r[MUL_DEPTH-1];

    for (genvar p = 0; p < PAR; p++) begin : g_lane
      assign bf_data[p]  = i_data[p];
      assign mul_data[p] = out_r[p];
      assign o_data[p]   = mul_out_r[p];
    end
  end

  // ASSERTIONS
  initial assert (DELAY >= 1 && (DELAY & (DELAY - 1)) == 0);

  // A block is a whole number of butterfly groups, so a second-half sample always has its partner.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !second || line_valid_r[DELAY-1]);

endmodule
