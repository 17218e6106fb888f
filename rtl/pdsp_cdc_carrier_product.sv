// One lag-one product of the carrier measurement on exact integers.
module pdsp_cdc_carrier_product
  import pdsp_pkg::*;
#(
    localparam int TERM_W = 2 * SAMPLE_W + 1
) (
    input  logic                     i_clk,
    input  sample_t                  i_now,
    input  sample_t                  i_previous,
    output logic signed [TERM_W-1:0] o_re,        // 2 clocks after the samples
    output logic signed [TERM_W-1:0] o_im
);

  // The samples are registered ahead of the multiplies, because the multiplies behind
  // the input delay of the ports did not meet the clock after layout.
  sample_t now_r;
  sample_t previous_r;

  always_ff @(posedge i_clk) begin
    now_r <= i_now;
    previous_r <= i_previous;
  end

  // PRODUCT
  // x[l] * conj(x[l-1])
  function automatic logic signed [2*TERM_W-1:0] lag_product(input sample_t now,
                                                             input sample_t previous);
    logic signed [TERM_W-1:0] now_re;
    logic signed [TERM_W-1:0] now_im;
    logic signed [TERM_W-1:0] previous_re;
    logic signed [TERM_W-1:0] previous_im;
    logic signed [TERM_W-1:0] re;
    logic signed [TERM_W-1:0] im;
    now_re = TERM_W'(now.re);
    now_im = TERM_W'(now.im);
    previous_re = TERM_W'(previous.re);
    previous_im = TERM_W'(previous.im);
    re = now_re * previous_re + now_im * previous_im;
    im = now_im * previous_re - now_re * previous_im;
    return {re, im};
  endfunction

  logic signed [TERM_W-1:0] re_r;
  logic signed [TERM_W-1:0] im_r;

  always_ff @(posedge i_clk) {re_r, im_r} <= lag_product(now_r, previous_r);

  assign o_re = re_r;
  assign o_im = im_r;

endmodule
