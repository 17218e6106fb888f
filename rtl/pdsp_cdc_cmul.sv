// Complex multiply over two clocks, partial products and then rounded sums.
module pdsp_cdc_cmul
  import pdsp_cdc_pkg::*;
#(
    parameter int B_W   = FFT_W,    // second operand component
    parameter int SHIFT = TW_SHIFT
) (
    input  logic                  i_clk,
    input  cpx_t                  i_a,
    input  logic signed [B_W-1:0] i_b_re,
    input  logic signed [B_W-1:0] i_b_im,
    output cpx_t                  o_product
);

  product_t product_r;
  cpx_t result_r;

  always_ff @(posedge i_clk) begin
    product_r <= multiply(i_a, FFT_W'(i_b_re), FFT_W'(i_b_im));
    result_r  <= accumulate(product_r, SHIFT);
  end

  assign o_product = result_r;

  // ASSERTIONS
  initial assert (B_W <= FFT_W && SHIFT >= 1);

endmodule
