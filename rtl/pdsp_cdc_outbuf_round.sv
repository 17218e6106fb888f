// Rounding of one transform output to a sample.
module pdsp_cdc_outbuf_round
  import pdsp_pkg::*;
  import pdsp_cdc_pkg::*;
(
    input  cpx_t    i_data,
    output sample_t o_sample
);

  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;

  function automatic logic signed [SAMPLE_W-1:0] to_sample(input logic signed [FFT_W-1:0] value);
    logic signed [FFT_W:0] rounded;
    rounded = ((FFT_W + 1)'(value) + (FFT_W + 1)'(1 << (FRAC_W - 1))) >>> FRAC_W;
    if (rounded > (FFT_W + 1)'(SAMPLE_MAX)) return SAMPLE_W'(SAMPLE_MAX);
    if (rounded < -(FFT_W + 1)'(SAMPLE_MAX + 1)) return SAMPLE_W'(-(SAMPLE_MAX + 1));
    return rounded[SAMPLE_W-1:0];
  endfunction

  assign o_sample.re = to_sample(i_data.re);
  assign o_sample.im = to_sample(i_data.im);

endmodule
