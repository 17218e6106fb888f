// Clock-tone products of one detector element, zero lag and lag one.
module pdsp_tr_ted_element
  import pdsp_pkg::*;
#(
    parameter int PROD_W = 2 * SAMPLE_W + 2
) (
    input  logic                          i_clk,
    input  sample_t     [1:0]             i_sample,   // [polarization]
    input  sample_t     [1:0]             i_earlier,  // the sample before, same order
    output logic signed [7:0][PROD_W-1:0] o_products  // one clock after the samples
);

  // Part indices, as pdsp_tr_ted sums them
  localparam int A_XX = 0;
  localparam int A_YY = 1;
  localparam int L_XX = 2;
  localparam int L_YY = 3;
  localparam int Z_RE = 4;
  localparam int Z_IM = 5;
  localparam int L_RE = 6;
  localparam int L_IM = 7;

  typedef logic signed [PROD_W-1:0] prod_t;

  function automatic prod_t mul(input logic signed [SAMPLE_W-1:0] a,
                                input logic signed [SAMPLE_W-1:0] b);
    return PROD_W'(a * b);
  endfunction

  prod_t [7:0] prod_r;

  always_ff @(posedge i_clk) begin
    sample_t x;
    sample_t y;
    sample_t ax;
    sample_t ay;
    x  = i_sample[0];
    y  = i_sample[1];
    ax = i_earlier[0];
    ay = i_earlier[1];
    prod_r[A_XX] <= (mul(x.re, x.re) + mul(x.im, x.im)) <<< 1;
    prod_r[A_YY] <= (mul(y.re, y.re) + mul(y.im, y.im)) <<< 1;
    prod_r[Z_RE] <= (mul(x.re, y.re) + mul(x.im, y.im)) <<< 1;
    prod_r[Z_IM] <= (mul(x.im, y.re) - mul(x.re, y.im)) <<< 1;
    // pair (m-1, m): a is the earlier sample, x the later
    prod_r[L_XX] <= (mul(ax.re, x.re) + mul(ax.im, x.im)) <<< 1;
    prod_r[L_YY] <= (mul(ay.re, y.re) + mul(ay.im, y.im)) <<< 1;
    prod_r[L_RE] <= mul(ax.re, y.re) + mul(ax.im, y.im) + mul(x.re, ay.re) + mul(x.im, ay.im);
    prod_r[L_IM] <= mul(ax.im, y.re) - mul(ax.re, y.im) + mul(x.im, ay.re) - mul(x.re, ay.im);
  end

  assign o_products = prod_r;

endmodule
