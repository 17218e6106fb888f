// Carrier bin from the lag-one autocorrelation of the input.
module pdsp_cdc_carrier
  import pdsp_pkg::*;
#(
    parameter int LANES  = 80,
    parameter int POINTS = 1024
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  logic                   i_valid,
    input  sample_t  [2*LANES-1:0] i_x,
    input  sample_t  [2*LANES-1:0] i_y,
    output logic                   o_done,
    output carrier_t               o_bin
);

  localparam int S = 2 * LANES;
  localparam int PRODUCTS = (S / 2 < 16) ? S / 2 : 16;  // per polarization
  localparam int STRIDE = S / PRODUCTS;
  localparam int TERMS = 2 * PRODUCTS;
  localparam int TERM_W = 2 * SAMPLE_W + 1;
  localparam int PRODUCT_STAGES = 2;
  localparam int TREE_STAGES = 2;
  localparam int SUM_W = TERM_W + $clog2(TERMS);

  // PRODUCTS
  logic signed [TERMS-1:0][TERM_W-1:0] re_terms;
  logic signed [TERMS-1:0][TERM_W-1:0] im_terms;

  for (genvar j = 0; j < PRODUCTS; j++) begin : g_product
    pdsp_cdc_carrier_product u_x (
        .i_clk     (i_clk),
        .i_now     (i_x[1+j*STRIDE]),
        .i_previous(i_x[j*STRIDE]),
        .o_re      (re_terms[j]),
        .o_im      (im_terms[j])
    );

    pdsp_cdc_carrier_product u_y (
        .i_clk     (i_clk),
        .i_now     (i_y[1+j*STRIDE]),
        .i_previous(i_y[j*STRIDE]),
        .o_re      (re_terms[PRODUCTS+j]),
        .o_im      (im_terms[PRODUCTS+j])
    );
  end

  // SUMS PER BEAT
  logic signed [SUM_W-1:0] re_sum;
  logic signed [SUM_W-1:0] im_sum;

  pdsp_adder_tree #(
      .N     (TERMS),
      .IN_W  (TERM_W),
      .OUT_W (SUM_W),
      .STAGES(TREE_STAGES)
  ) u_re_tree (
      .i_clk  (i_clk),
      .i_terms(re_terms),
      .o_sum  (re_sum)
  );

  pdsp_adder_tree #(
      .N     (TERMS),
      .IN_W  (TERM_W),
      .OUT_W (SUM_W),
      .STAGES(TREE_STAGES)
  ) u_im_tree (
      .i_clk  (i_clk),
      .i_terms(im_terms),
      .o_sum  (im_sum)
  );

  // MEASUREMENT
  pdsp_cdc_carrier_bin #(
      .POINTS(POINTS),
      .SUM_W (SUM_W),
      .DELAY (PRODUCT_STAGES + TREE_STAGES)
  ) u_bin (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_valid(i_valid),
      .i_re   (re_sum),
      .i_im   (im_sum),
      .o_done (o_done),
      .o_bin  (o_bin)
  );

  // ASSERTIONS
  initial assert (S % PRODUCTS == 0);

endmodule
