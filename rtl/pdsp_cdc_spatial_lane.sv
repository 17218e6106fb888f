// One lane of a lane-network stage, its butterfly register and its twiddle.
module pdsp_cdc_spatial_lane
  import pdsp_cdc_pkg::*;
#(
    parameter bit LOWER = 1'b0,  // takes the difference of the pair
    parameter bit SHIFT = 1'b0,
    parameter int W_RE = 1 << TW_SHIFT,
    parameter int W_IM = 0
) (
    input  logic i_clk,
    input  cpx_t i_a,
    input  cpx_t i_b,
    output cpx_t o_data
);

  localparam logic signed [TW_W-1:0] RE = TW_W'(W_RE);
  localparam logic signed [TW_W-1:0] IM = TW_W'(W_IM);
  localparam bit ONE = RE == TW_W'(1 << TW_SHIFT) && IM == '0;
  localparam bit MINUS_J = RE == '0 && IM == -TW_W'(1 << TW_SHIFT);
  localparam bit PLUS_J = RE == '0 && IM == TW_W'(1 << TW_SHIFT);

  cpx_t bf_r;
  cpx_t stage_r;

  always_ff @(posedge i_clk) bf_r <= butterfly(i_a, i_b, LOWER, SHIFT);

  // A twiddle of 1 or -j (+j inverse) takes the exact product in the first of the two
  // clocks instead of a multiply.
  if (ONE || MINUS_J || PLUS_J) begin : g_trivial
    cpx_t rotated_r;

    always_ff @(posedge i_clk) begin
      rotated_r <= ONE ? bf_r : quarter_turn(bf_r, PLUS_J);
      stage_r   <= rotated_r;
    end
  end else begin : g_multiply
    product_t product_r;

    always_ff @(posedge i_clk) begin
      product_r <= multiply(bf_r, RE, IM);
      stage_r   <= accumulate(product_r, TW_SHIFT);
    end
  end

  assign o_data = stage_r;

endmodule
