// One lane of the coefficient recursion, from phase step to tapered coefficient.
module pdsp_cdc_coef_writer
  import pdsp_cdc_pkg::*;
(
    input logic i_clk,
    input logic i_load,  // take the start values
    input logic i_issue,  // step to the lane's next bin
    input logic [PHASE_W-1:0] i_theta_start,
    input logic [PHASE_W-1:0] i_delta_start,
    input logic signed [GROUP_W-1:0] i_group_start,
    input logic [PHASE_W-1:0] i_delta_step,
    input logic signed [GROUP_W-1:0] i_group_step,  // negative on down lanes
    output coef_t o_coef
);

  // The largest amplitude is that of step 0, 4,094 at the shipped widths.
  localparam int TAPER_W = $clog2(taper_amplitude(0) + 1);
  localparam int PRODUCT_W = TRIG_W + TAPER_W + 1;

  // PHASE RECURSION
  logic [PHASE_W-1:0] theta_r;
  logic [PHASE_W-1:0] delta_r;
  logic signed [GROUP_W-1:0] group_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      theta_r <= i_theta_start;
      delta_r <= i_delta_start;
      group_r <= i_group_start;
    end else if (i_issue) begin
      theta_r <= theta_r + delta_r;
      delta_r <= delta_r + i_delta_step;
      group_r <= group_r + i_group_step;
    end
  end

  // TAPER
  logic [TAPER_W-1:0] taper_table[TAPER_STEPS+1];
  logic [TAPER_W-1:0] amp_r;

  for (genvar z = 0; z <= TAPER_STEPS; z++) begin : g_taper
    localparam logic [TAPER_W-1:0] AMPLITUDE = TAPER_W'(taper_amplitude(z));
    assign taper_table[z] = AMPLITUDE;
  end

  // Counts thresholds passed by |group| without forming it, one compare per sign
  function automatic int taper_step(input logic signed [GROUP_W-1:0] group);
    logic signed [GROUP_W-1:0] threshold;
    int step;
    step = 0;
    for (int i = 0; i < TAPER_STEPS; i++) begin
      threshold = GROUP_W'(64'd3 << 21) * GROUP_W'(48 + i);
      if (group > threshold || group < -threshold) step++;
    end
    return step;
  endfunction

  always_ff @(posedge i_clk) amp_r <= taper_table[taper_step(group_r)];

  // SIN AND COS
  function automatic logic signed [COEF_W-1:0] finish(input logic signed [PRODUCT_W-1:0] product);
    logic signed [PRODUCT_W-1:0] rounded;
    rounded = (product + PRODUCT_W'(1 << (AMP_SHIFT - 1))) >>> AMP_SHIFT;
    if (rounded > PRODUCT_W'(COEF_FULL)) return COEF_W'(COEF_FULL);
    if (rounded < -PRODUCT_W'(COEF_FULL)) return COEF_W'(-COEF_FULL);
    return rounded[COEF_W-1:0];
  endfunction

  logic signed [TRIG_W-1:0] cos_r;
  logic signed [TRIG_W-1:0] sin_r;
  logic signed [TAPER_W:0] amp_hold_r;
  logic signed [PRODUCT_W-1:0] re_r;
  logic signed [PRODUCT_W-1:0] im_r;

  pdsp_sincos_reg #(
      .ANGLE_W(ANGLE_IN_W),
      .OUT_W  (TRIG_W)
  ) u_sincos (
      .i_clk  (i_clk),
      .i_angle(theta_r[PHASE_W-1-:ANGLE_IN_W]),
      .o_cos  (cos_r),
      .o_sin  (sin_r)
  );

  always_ff @(posedge i_clk) begin
    amp_hold_r <= $signed({1'b0, amp_r});
    re_r <= cos_r * amp_hold_r;
    im_r <= sin_r * amp_hold_r;
    o_coef.re <= finish(re_r);
    o_coef.im <= finish(im_r);
  end

  // ASSERTIONS
  initial assert (TAPER_W <= AMP_W);

endmodule
