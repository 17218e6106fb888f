// Tap energy, error limits and the DC determinant of the equalizer taps.
module pdsp_eq_check
  import pdsp_pkg::*;
#(
    parameter int TAPS = 15
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic        i_valid,
    input tap_t        i_taps       [4][TAPS],
    input logic [15:0] i_err_power,
    input logic        i_dd,
    input logic [15:0] i_mod_power,
    input logic [15:0] i_tap_limit,
    input logic [15:0] i_err_limit,
    input logic [15:0] i_sing_thresh,

    output logic        o_valid,       // ten clocks after i_valid
    output logic        o_over,
    output logic        o_singular,
    output logic [15:0] o_tap_energy,
    output logic [15:0] o_err_power,
    output logic        o_dd,
    output logic [15:0] o_mod_power
);

  localparam int DEPTH = 10;
  localparam int SQ_W = 2 * TAP_W;
  localparam int ENERGY_W = SQ_W + 8;
  localparam int SUM_W = TAP_W + 4;
  localparam int H_W = 16;
  localparam int DET_W = 2 * H_W + 2;
  localparam int D_W = 16;
  localparam int D_MAX = (1 << (D_W - 1)) - 1;
  localparam int TERMS = 8 * TAPS;
  localparam int HP_W = 2 * H_W;
  localparam int DP_W = 2 * D_W;

  // VALID AND SIDE INPUTS
  logic [DEPTH-1:0] valid_r;
  logic [DEPTH-1:0][15:0] err_power_r;
  logic [DEPTH-1:0] dd_r;
  logic [DEPTH-1:0][15:0] mod_power_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DEPTH-2:0], i_valid};
    end
    err_power_r <= {err_power_r[DEPTH-2:0], i_err_power};
    dd_r <= {dd_r[DEPTH-2:0], i_dd};
    mod_power_r <= {mod_power_r[DEPTH-2:0], i_mod_power};
  end

  assign o_valid = valid_r[DEPTH-1];
  assign o_err_power = err_power_r[DEPTH-1];
  assign o_dd = dd_r[DEPTH-1];
  assign o_mod_power = mod_power_r[DEPTH-1];

  // TAP ENERGY
  logic [TERMS-1:0][SQ_W-1:0] squares_r;

  for (genvar f = 0; f < 4; f++) begin : g_sq_filter
    for (genvar n = 0; n < TAPS; n++) begin : g_sq_tap
      pdsp_eq_check_square u_square (
          .i_clk(i_clk),
          .i_tap(i_taps[f][n]),
          .o_re (squares_r[2*(f*TAPS+n)]),
          .o_im (squares_r[2*(f*TAPS+n)+1])
      );
    end
  end

  logic signed [ENERGY_W-1:0] energy;

  pdsp_adder_tree #(
      .N     (TERMS),
      .IN_W  (SQ_W),
      .OUT_W (ENERGY_W),
      .GROUP (4),
      .STAGES(4)
  ) u_energy (
      .i_clk  (i_clk),
      .i_terms(squares_r),
      .o_sum  (energy)
  );

  logic [15:0] tap_energy_r;
  logic [ENERGY_W-1:0] energy_shifted;

  assign energy_shifted = energy >>> 18;

  always_ff @(posedge i_clk) begin
    tap_energy_r <= (energy_shifted > ENERGY_W'(16'hFFFF)) ? 16'hFFFF : 16'(energy_shifted);
  end

  // DC GAINS
  logic signed [SUM_W-1:0] dc_sum[4][2];

  for (genvar f = 0; f < 4; f++) begin : g_dc
    logic [TAPS-1:0][TAP_W-1:0] taps_re;
    logic [TAPS-1:0][TAP_W-1:0] taps_im;

    for (genvar n = 0; n < TAPS; n++) begin : g_tap
      assign taps_re[n] = i_taps[f][n].re;
      assign taps_im[n] = i_taps[f][n].im;
    end

    pdsp_adder_tree #(
        .N     (TAPS),
        .IN_W  (TAP_W),
        .OUT_W (SUM_W),
        .GROUP (4),
        .STAGES(2)
    ) u_dc_re (
        .i_clk  (i_clk),
        .i_terms(taps_re),
        .o_sum  (dc_sum[f][0])
    );

    pdsp_adder_tree #(
        .N     (TAPS),
        .IN_W  (TAP_W),
        .OUT_W (SUM_W),
        .GROUP (4),
        .STAGES(2)
    ) u_dc_im (
        .i_clk  (i_clk),
        .i_terms(taps_im),
        .o_sum  (dc_sum[f][1])
    );
  end

  function automatic logic signed [H_W-1:0] gain(input logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] shifted;
    logic signed [  H_W-1:0] result;
    shifted = sum >>> 4;
    if (shifted > SUM_W'(D_MAX)) result = H_W'(D_MAX);
    else if (shifted < -SUM_W'(D_MAX) - 1) result = H_W'(-D_MAX - 1);
    else result = H_W'(shifted);
    return result;
  endfunction

  logic signed [H_W-1:0] h_xx_re, h_xx_im, h_xy_re, h_xy_im;
  logic signed [H_W-1:0] h_yx_re, h_yx_im, h_yy_re, h_yy_im;

  assign h_xx_re = gain(dc_sum[FILTER_XX][0]);
  assign h_xx_im = gain(dc_sum[FILTER_XX][1]);
  assign h_xy_re = gain(dc_sum[FILTER_XY][0]);
  assign h_xy_im = gain(dc_sum[FILTER_XY][1]);
  assign h_yx_re = gain(dc_sum[FILTER_YX][0]);
  assign h_yx_im = gain(dc_sum[FILTER_YX][1]);
  assign h_yy_re = gain(dc_sum[FILTER_YY][0]);
  assign h_yy_im = gain(dc_sum[FILTER_YY][1]);

  // DETERMINANT
  logic signed [HP_W-1:0] det_prod_r[8];

  always_ff @(posedge i_clk) begin
    det_prod_r[0] <= HP_W'(h_xx_re * h_yy_re);
    det_prod_r[1] <= HP_W'(h_xx_im * h_yy_im);
    det_prod_r[2] <= HP_W'(h_xy_re * h_yx_re);
    det_prod_r[3] <= HP_W'(h_xy_im * h_yx_im);
    det_prod_r[4] <= HP_W'(h_xx_re * h_yy_im);
    det_prod_r[5] <= HP_W'(h_xx_im * h_yy_re);
    det_prod_r[6] <= HP_W'(h_xy_re * h_yx_im);
    det_prod_r[7] <= HP_W'(h_xy_im * h_yx_re);
  end

  function automatic logic signed [D_W-1:0] det_scale(input logic signed [DET_W-1:0] det);
    logic signed [DET_W-1:0] shifted;
    logic signed [  D_W-1:0] result;
    shifted = det >>> 12;
    if (shifted > DET_W'(D_MAX)) result = D_W'(D_MAX);
    else if (shifted < -DET_W'(D_MAX) - 1) result = D_W'(-D_MAX - 1);
    else result = D_W'(shifted);
    return result;
  endfunction

  logic signed [DET_W-1:0] det_re;
  logic signed [DET_W-1:0] det_im;
  logic signed [  D_W-1:0] det_re_r;
  logic signed [  D_W-1:0] det_im_r;

  assign det_re = DET_W'($signed(
      det_prod_r[0]
  )) - DET_W'($signed(
      det_prod_r[1]
  )) - DET_W'($signed(
      det_prod_r[2]
  )) + DET_W'($signed(
      det_prod_r[3]
  ));
  assign det_im = DET_W'($signed(
      det_prod_r[4]
  )) + DET_W'($signed(
      det_prod_r[5]
  )) - DET_W'($signed(
      det_prod_r[6]
  )) - DET_W'($signed(
      det_prod_r[7]
  ));

  always_ff @(posedge i_clk) begin
    det_re_r <= det_scale(det_re);
    det_im_r <= det_scale(det_im);
  end

  logic [2*D_W-1:0] det_sq_re_r;
  logic [2*D_W-1:0] det_sq_im_r;
  logic [  2*D_W:0] det_power_r;

  always_ff @(posedge i_clk) begin
    det_sq_re_r <= DP_W'(det_re_r * det_re_r);
    det_sq_im_r <= DP_W'(det_im_r * det_im_r);
    det_power_r <= (2 * D_W + 1)'(det_sq_re_r) + (2 * D_W + 1)'(det_sq_im_r);
  end

  // THRESHOLD
  logic [15:0] sing_thresh_r;
  logic [31:0] thresh_prod_r;
  logic [15:0] thresh_r;
  logic [31:0] thresh_sq_r;
  logic [2:0][2*D_W:0] det_power_delay_r;
  logic [2:0][15:0] tap_energy_delay_r;

  always_ff @(posedge i_clk) begin
    sing_thresh_r <= i_sing_thresh;
    thresh_prod_r <= sing_thresh_r * tap_energy_r;
    thresh_r <= 16'(thresh_prod_r >> 18);
    thresh_sq_r <= thresh_r * thresh_r;
    det_power_delay_r <= {det_power_delay_r[1:0], det_power_r};
    tap_energy_delay_r <= {tap_energy_delay_r[1:0], tap_energy_r};
  end

  // DECISIONS
  always_ff @(posedge i_clk) begin
    o_singular <= det_power_delay_r[2] < (2 * D_W + 1)'(thresh_sq_r);
    o_over <= (tap_energy_delay_r[2] > i_tap_limit) || (err_power_r[DEPTH-2] > i_err_limit);
    o_tap_energy <= tap_energy_delay_r[2];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_flush_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !o_valid);
`endif

endmodule
