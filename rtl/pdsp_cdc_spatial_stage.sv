// One stage of the lane network, butterflies across the lanes and their twiddles.
module pdsp_cdc_spatial_stage
  import pdsp_cdc_pkg::*;
#(
    parameter int PAR     = 64,
    parameter int STAGE   = 0,     // position within the lane network
    parameter bit SHIFT   = 1'b0,
    parameter bit INVERSE = 1'b0
) (
    input  logic           i_clk,
    input  cpx_t [PAR-1:0] i_data,
    output cpx_t [PAR-1:0] o_data
);

  localparam int HALF = PAR >> (STAGE + 1);

  // Every lane is a butterfly register and a two-clock twiddle multiply. Lanes whose twiddle
  // is 1 or -j (+j inverse) take the exact product in the first of the two clocks instead.
  cpx_t [PAR-1:0] bf_r;
  cpx_t [PAR-1:0] stage_r;

  for (genvar i = 0; i < PAR; i++) begin : g_lane
    localparam bit LOWER = (i % (2 * HALF)) >= HALF;
    localparam twiddle_t W = LOWER ? twiddle(i % HALF, 2 * HALF, INVERSE) : twiddle(0, 1, INVERSE);
    localparam bit ONE = W.re == TW_W'(1 << TW_SHIFT) && W.im == '0;
    localparam bit MINUS_J = W.re == '0 && W.im == -TW_W'(1 << TW_SHIFT);
    localparam bit PLUS_J = W.re == '0 && W.im == TW_W'(1 << TW_SHIFT);

    always_ff @(posedge i_clk) begin
      if (LOWER) bf_r[i] <= butterfly(i_data[i-HALF], i_data[i], 1'b1, SHIFT);
      else bf_r[i] <= butterfly(i_data[i], i_data[i+HALF], 1'b0, SHIFT);
    end

    if (ONE || MINUS_J || PLUS_J) begin : g_trivial
      cpx_t rotated_r;

      always_ff @(posedge i_clk) begin
        rotated_r  <= ONE ? bf_r[i] : quarter_turn(bf_r[i], PLUS_J);
        stage_r[i] <= rotated_r;
      end
    end else begin : g_multiply
      product_t product_r;

      always_ff @(posedge i_clk) begin
        product_r  <= multiply(bf_r[i], W.re, W.im);
        stage_r[i] <= accumulate(product_r, TW_SHIFT);
      end
    end
  end

  assign o_data = stage_r;

  // ASSERTIONS
  initial assert (HALF >= 1);

endmodule
