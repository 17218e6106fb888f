// One transform lane of a delay feedback stage, its twiddle multiply and its butterfly.
module pdsp_cdc_sdf_lane
  import pdsp_cdc_pkg::*;
#(
    parameter int DELAY   = 8,
    parameter bit DIT     = 1'b0,
    parameter bit INVERSE = 1'b0,
    parameter bit SHIFT   = 1'b0
) (
    input  logic     i_clk,
    input  logic     i_second,   // the butterfly takes the second half of its group
    input  twiddle_t i_twiddle,
    input  cpx_t     i_data,
    output cpx_t     o_data
);

  localparam bit TRIVIAL = DELAY <= 2;
  localparam twiddle_t ONE = '{re: TW_W'(1 << TW_SHIFT), im: '0};

  cpx_t mul_data;
  cpx_t mul_out_r;
  cpx_t bf_data;
  cpx_t out_r;

  // MULTIPLY
  // With at most two table entries every twiddle is 1 or a quarter turn, and the product
  // is exact in the first clock, so no multiplier is built.
  if (TRIVIAL) begin : g_trivial
    cpx_t rotated_r;

    always_ff @(posedge i_clk) begin
      rotated_r <= (i_twiddle != ONE) ? quarter_turn(mul_data, INVERSE) : mul_data;
      mul_out_r <= rotated_r;
    end
  end else begin : g_multiply
    pdsp_cdc_cmul u_cmul (
        .i_clk    (i_clk),
        .i_a      (mul_data),
        .i_b_re   (i_twiddle.re),
        .i_b_im   (i_twiddle.im),
        .o_product(mul_out_r)
    );
  end

  // DELAY LINE AND BUTTERFLY
  cpx_t [DELAY-1:0] line_r;

  always_ff @(posedge i_clk) begin
    if (i_second) begin
      line_r[0] <= butterfly(line_r[DELAY-1], bf_data, 1'b1, SHIFT);
      out_r <= butterfly(line_r[DELAY-1], bf_data, 1'b0, SHIFT);
    end else begin
      line_r[0] <= bf_data;
      out_r <= line_r[DELAY-1];
    end
  end

  if (DELAY > 1) begin : g_line
    always_ff @(posedge i_clk) line_r[DELAY-1:1] <= line_r[DELAY-2:0];
  end

  // ORDER
  if (DIT) begin : g_dit
    assign mul_data = i_data;
    assign bf_data  = mul_out_r;
    assign o_data   = out_r;
  end else begin : g_dif
    assign bf_data  = i_data;
    assign mul_data = out_r;
    assign o_data   = mul_out_r;
  end

endmodule
