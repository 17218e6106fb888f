// Real products of one equalizer tap with its window sample.
module pdsp_eq_slice_product
  import pdsp_pkg::*;
(
    input  logic                             i_clk,
    input  tap_t                             i_tap,
    input  sample_t                          i_sample,
    output logic signed [TAP_W+SAMPLE_W-1:0] o_rr,
    output logic signed [TAP_W+SAMPLE_W-1:0] o_ii,
    output logic signed [TAP_W+SAMPLE_W-1:0] o_ri,
    output logic signed [TAP_W+SAMPLE_W-1:0] o_ir
);

  localparam int PROD_W = TAP_W + SAMPLE_W;

  always_ff @(posedge i_clk) begin
    o_rr <= PROD_W'(i_tap.re * i_sample.re);
    o_ii <= PROD_W'(i_tap.im * i_sample.im);
    o_ri <= PROD_W'(i_tap.re * i_sample.im);
    o_ir <= PROD_W'(i_tap.im * i_sample.re);
  end

endmodule
