// Nine-tap fractional delay filter for one converter sample.
module pdsp_ingress_frac
  import pdsp_ingress_frac_table::*;
#(
    parameter int IN_W  = 11,
    parameter int OUT_W = 12
) (
    input  logic                                  i_clk,
    input  logic signed [FRAC_TAPS-1:0][IN_W-1:0] i_taps,   // element i is d(t - i)
    input  frac_coef_t  [FRAC_TAPS-1:0]           i_coef,
    output logic signed [    OUT_W-1:0]           o_sample
);

  localparam int PROD_W = IN_W + FRAC_COEF_W;
  localparam int SUM_W = PROD_W + 4;
  localparam int GROUPS = 3;
  localparam int GROUP_TAPS = FRAC_TAPS / GROUPS;

  // PRODUCTS
  logic signed [FRAC_TAPS-1:0][PROD_W-1:0] prod_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < FRAC_TAPS; i++) begin
      prod_r[i] <= PROD_W'($signed(i_taps[i]) * $signed(i_coef[i]));
    end
  end

  // PARTIAL SUMS
  logic signed [GROUPS-1:0][SUM_W-1:0] part_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic signed [SUM_W-1:0] acc;
      acc = '0;
      for (int i = 0; i < GROUP_TAPS; i++) acc += SUM_W'($signed(prod_r[g*GROUP_TAPS+i]));
      part_r[g] <= acc;
    end
  end

  // ROUND AND SATURATE
  localparam logic signed [SUM_W-1:0] OUT_MAX = SUM_W'((1 << (OUT_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] OUT_MIN = -SUM_W'(1 << (OUT_W - 1));

  logic signed [SUM_W-1:0] total;
  logic signed [SUM_W-1:0] rounded;
  logic signed [OUT_W-1:0] sample_r;

  always_comb begin
    total   = part_r[0] + part_r[1] + part_r[2] + SUM_W'(1 << (FRAC_COEF_FRAC - 1));
    rounded = total >>> FRAC_COEF_FRAC;
  end

  always_ff @(posedge i_clk) begin
    if (rounded > OUT_MAX) sample_r <= OUT_MAX[OUT_W-1:0];
    else if (rounded < OUT_MIN) sample_r <= OUT_MIN[OUT_W-1:0];
    else sample_r <= rounded[OUT_W-1:0];
  end

  assign o_sample = sample_r;

endmodule
