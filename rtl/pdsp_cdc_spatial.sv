// Fully parallel radix-2 transform across the lanes of one clock.
module pdsp_cdc_spatial
  import pdsp_cdc_pkg::*;
#(
    parameter int PAR       = 64,
    parameter int SLOT_BITS = 4,
    parameter int STAGE0    = 0,    // index of the first stage within the whole transform
    parameter bit INVERSE   = 1'b0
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

  localparam int STAGES = $clog2(PAR);
  localparam int DEPTH = 3 * STAGES;

  // TWIDDLES
  // Lane i of stage s takes the difference when bit (STAGES-1-s) of i is set.
  twiddle_t table_w[STAGES][PAR];

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    for (genvar i = 0; i < PAR; i++) begin : g_lane
      localparam int HALF = PAR >> (s + 1);
      localparam bit LOWER = (i % (2 * HALF)) >= HALF;
      localparam twiddle_t W = LOWER ? twiddle(
          i % HALF, 2 * HALF, INVERSE
      ) : twiddle(
          0, 1, INVERSE
      );
      assign table_w[s][i] = W;
    end
  end

  // NETWORK
  // Every stage is a butterfly register and a two-clock twiddle multiply.
  cpx_t bf_r[STAGES][PAR];
  product_t product_r[STAGES][PAR];
  cpx_t stage_r[STAGES][PAR];

  function automatic cpx_t stage_in(input int s, input int i);
    if (s == 0) return i_data[i];
    return stage_r[s-1][i];
  endfunction

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < STAGES * PAR; n++) begin
      int s;
      int i;
      int half;
      bit lower;
      bit shift;
      s = n >> $clog2(PAR);
      i = n & (PAR - 1);
      half = PAR >> (s + 1);
      lower = (i & half) != 0;
      shift = ((STAGE0 + s) % 2) == 1;
      if (lower) bf_r[s][i] <= butterfly(stage_in(s, i - half), stage_in(s, i), 1'b1, shift);
      else bf_r[s][i] <= butterfly(stage_in(s, i), stage_in(s, i + half), 1'b0, shift);
      product_r[s][i] <= multiply(bf_r[s][i], table_w[s][i].re, table_w[s][i].im);
      stage_r[s][i]   <= accumulate(product_r[s][i], TW_SHIFT);
    end
  end

  // Decimation in frequency leaves the bins in bit-reversed lane order.
  for (genvar k = 0; k < PAR; k++) begin : g_order
    assign o_data[k] = stage_r[STAGES-1][bitrev(k, STAGES)];
  end

  // SIDE CHANNEL
  logic [DEPTH-1:0] valid_r;
  logic [DEPTH-1:0][SLOT_BITS-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[DEPTH-2:0], i_valid};
    slot_r <= {slot_r[DEPTH-2:0], i_slot};
  end

  assign o_valid = valid_r[DEPTH-1];
  assign o_slot  = slot_r[DEPTH-1];

  // ASSERTIONS
  initial assert (PAR >= 2 && (PAR & (PAR - 1)) == 0);

endmodule
