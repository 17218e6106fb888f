// Converter front end: DC, skew, gain, IQ orthogonalization and loss of signal.
module pdsp_ingress
  import pdsp_pkg::*;
#(
    parameter int LANES = 80
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  ingress_cfg_t                             i_cfg,
    input  logic            [2*LANES-1:0][ADC_W-1:0] i_adc_xi,
    input  logic            [2*LANES-1:0][ADC_W-1:0] i_adc_xq,
    input  logic            [2*LANES-1:0][ADC_W-1:0] i_adc_yi,
    input  logic            [2*LANES-1:0][ADC_W-1:0] i_adc_yq,
    output logic                                     o_valid,
    output sample_t         [2*LANES-1:0]            o_x,
    output sample_t         [2*LANES-1:0]            o_y,
    output ingress_status_t                          o_status
);

  localparam int N = 2 * LANES;
  localparam int CONVERTERS = 4;
  localparam int K_W = 12;
  localparam int LATENCY = 9;
  localparam int MEAS_LOG = $clog2(N + 1) - 1 < 4 ? $clog2(N + 1) - 1 : 4;
  localparam int MEAS = 1 << MEAS_LOG;
  localparam int MEAS_GROUP = MEAS < 4 ? MEAS : 4;
  localparam int MEAS_GROUPS = MEAS / MEAS_GROUP;
  localparam int GAIN_ACC_W = 24;
  localparam int GAIN_W = 16;
  localparam int RHO_ACC_W = 24;
  localparam int RHO_W = 16;
  localparam int ACC_SHIFT = 8;  // accumulator bits below the applied value
  localparam logic [GAIN_ACC_W-1:0] GAIN_UNITY = GAIN_ACC_W'(1 << 20);
  localparam int SQ_W = 2 * SAMPLE_W;
  localparam int YSUM_W = SQ_W + MEAS_LOG + 1;
  localparam int ERR_W = YSUM_W + 1;
  localparam int WIN_ACC_W = 32;
  localparam int LOOP_W = 40;  // loop sums before saturation

  // PIPELINE VALID
  // The pipeline is not reset, so the loops and the power window wait until the
  // first word after reset reaches the statistics they read.
  logic [LATENCY+2:0] valid_r;
  logic dc_ready;
  logic window_ready;
  logic loop_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY+1:0], 1'b1};
  end

  assign o_valid = valid_r[LATENCY-1];
  assign dc_ready = valid_r[1];
  assign window_ready = valid_r[3];
  assign loop_ready = valid_r[LATENCY+2];

  // CONVERTER LANES
  logic [CONVERTERS-1:0][N-1:0][ADC_W-1:0] adc;
  logic signed [CONVERTERS-1:0][N-1:0][K_W-1:0] skewed;
  logic [CONVERTERS-1:0][15:0] clock_power;

  assign adc[0] = i_adc_xi;
  assign adc[1] = i_adc_xq;
  assign adc[2] = i_adc_yi;
  assign adc[3] = i_adc_yq;

  for (genvar l = 0; l < CONVERTERS; l++) begin : g_lane
    pdsp_ingress_lane #(
        .LANES(LANES),
        .K_W  (K_W)
    ) u_lane (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_adc     (adc[l]),
        .i_skew    (i_cfg.skew[l]),
        .i_dc_shift(i_cfg.dc_shift),
        .i_freeze  (i_cfg.freeze || !dc_ready),
        .o_sample  (skewed[l]),
        .o_power   (clock_power[l])
    );
  end

  // ORTHOGONALIZATION AND GAIN
  logic [CONVERTERS-1:0][GAIN_ACC_W-1:0] gain_acc_r;
  logic signed [1:0][RHO_ACC_W-1:0] rho_acc_r;
  logic signed [CONVERTERS-1:0][N-1:0][SAMPLE_W-1:0] out;

  for (genvar p = 0; p < 2; p++) begin : g_pol
    for (genvar i = 0; i < N; i++) begin : g_sample
      pdsp_ingress_orth #(
          .IN_W  (K_W),
          .RHO_W (RHO_W),
          .GAIN_W(GAIN_W),
          .OUT_W (SAMPLE_W)
      ) u_orth (
          .i_clk   (i_clk),
          .i_i     (skewed[2*p][i]),
          .i_q     (skewed[2*p+1][i]),
          .i_rho   (RHO_W'($signed(rho_acc_r[p]) >>> ACC_SHIFT)),
          .i_gain_i(GAIN_W'(gain_acc_r[2*p] >> ACC_SHIFT)),
          .i_gain_q(GAIN_W'(gain_acc_r[2*p+1] >> ACC_SHIFT)),
          .o_i     (out[2*p][i]),
          .o_q     (out[2*p+1][i])
      );
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_out
    assign o_x[i].re = out[0][i];
    assign o_x[i].im = out[1][i];
    assign o_y[i].re = out[2][i];
    assign o_y[i].im = out[3][i];
  end

  // LOOP STATISTICS
  logic [CONVERTERS-1:0][MEAS-1:0][SQ_W-1:0] out_square_r;
  logic signed [1:0][MEAS-1:0][SQ_W-1:0] out_cross_r;
  logic [CONVERTERS-1:0][YSUM_W-1:0] out_power_r;
  logic signed [1:0][YSUM_W-1:0] out_corr_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < CONVERTERS; l++) begin
      for (int i = 0; i < MEAS; i++) begin
        out_square_r[l][i] <= SQ_W'($signed(out[l][i]) * $signed(out[l][i]));
      end
    end
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < MEAS; i++) begin
        out_cross_r[p][i] <= SQ_W'($signed(out[2*p][i]) * $signed(out[2*p+1][i]));
      end
    end
  end

  // Sums of up to four, then of the groups, to keep two adder levels per stage
  logic [CONVERTERS-1:0][MEAS_GROUPS-1:0][YSUM_W-1:0] power_part_r;
  logic signed [1:0][MEAS_GROUPS-1:0][YSUM_W-1:0] corr_part_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < MEAS_GROUPS; g++) begin
      for (int l = 0; l < CONVERTERS; l++) begin
        logic [YSUM_W-1:0] acc;
        acc = '0;
        for (int i = 0; i < MEAS_GROUP; i++) acc += YSUM_W'(out_square_r[l][g*MEAS_GROUP+i]);
        power_part_r[l][g] <= acc;
      end
      for (int p = 0; p < 2; p++) begin
        logic signed [YSUM_W-1:0] acc;
        acc = '0;
        for (int i = 0; i < MEAS_GROUP; i++) begin
          acc += YSUM_W'($signed(out_cross_r[p][g*MEAS_GROUP+i]));
        end
        corr_part_r[p][g] <= acc;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < CONVERTERS; l++) begin
      logic [YSUM_W-1:0] acc;
      acc = '0;
      for (int g = 0; g < MEAS_GROUPS; g++) acc += power_part_r[l][g];
      out_power_r[l] <= acc >> MEAS_LOG;
    end
    for (int p = 0; p < 2; p++) begin
      logic signed [YSUM_W-1:0] acc;
      acc = '0;
      for (int g = 0; g < MEAS_GROUPS; g++) acc += $signed(corr_part_r[p][g]);
      out_corr_r[p] <= acc >>> MEAS_LOG;
    end
  end

  // GAIN LOOPS
  for (genvar l = 0; l < CONVERTERS; l++) begin : g_gain
    logic signed [ ERR_W-1:0] error;
    logic signed [LOOP_W-1:0] gain_next;

    always_comb begin
      error = ERR_W'(i_cfg.gain_target) - ERR_W'(out_power_r[l]);
      gain_next = LOOP_W'($signed({1'b0, gain_acc_r[l]})) +
          ((LOOP_W'(error) <<< ACC_SHIFT) >>> i_cfg.gain_shift);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        gain_acc_r[l] <= GAIN_UNITY;
      end else if (!i_cfg.freeze && loop_ready) begin
        if (gain_next < 0) gain_acc_r[l] <= '0;
        else if (gain_next > LOOP_W'({GAIN_ACC_W{1'b1}})) gain_acc_r[l] <= '1;
        else gain_acc_r[l] <= gain_next[GAIN_ACC_W-1:0];
      end
    end
  end

  // CORRELATION LOOPS
  for (genvar p = 0; p < 2; p++) begin : g_corr
    logic signed [LOOP_W-1:0] rho_next;

    always_comb begin
      rho_next = LOOP_W'($signed(rho_acc_r[p])) +
          ((LOOP_W'($signed(out_corr_r[p])) <<< 9) >>> i_cfg.iq_shift);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rho_acc_r[p] <= '0;
      end else if (!i_cfg.freeze && loop_ready) begin
        if (rho_next > LOOP_W'((1 << (RHO_ACC_W - 1)) - 1)) begin
          rho_acc_r[p] <= RHO_ACC_W'((1 << (RHO_ACC_W - 1)) - 1);
        end else if (rho_next < -LOOP_W'(1 << (RHO_ACC_W - 1))) begin
          rho_acc_r[p] <= RHO_ACC_W'(-(1 << (RHO_ACC_W - 1)));
        end else begin
          rho_acc_r[p] <= rho_next[RHO_ACC_W-1:0];
        end
      end
    end
  end

  // LOSS OF SIGNAL
  logic [15:0] window_count_r;
  logic window_end;
  logic [CONVERTERS-1:0][WIN_ACC_W-1:0] window_acc_r;
  logic [CONVERTERS-1:0][15:0] power_r;
  logic [CONVERTERS-1:0][WIN_ACC_W-1:0] window_total;
  logic [17:0] mean_power;
  logic los_r;
  logic [3:0] los_window_r;
  logic window_restart;

  assign window_end = (window_count_r == 16'((1 << i_cfg.los_window) - 1));

  // A new window length restarts the window, because a count already past the new
  // end would otherwise run on until it wraps.
  assign window_restart = i_cfg.los_window != los_window_r;

  always_ff @(posedge i_clk) los_window_r <= i_cfg.los_window;

  always_comb begin
    mean_power = '0;
    for (int l = 0; l < CONVERTERS; l++) begin
      window_total[l] = (window_acc_r[l] + WIN_ACC_W'(clock_power[l])) >> i_cfg.los_window;
      mean_power += 18'(power_next(window_total[l]));
    end
    mean_power = mean_power >> 2;
  end

  function automatic logic [15:0] power_next(input logic [WIN_ACC_W-1:0] total);
    return (total > WIN_ACC_W'(16'hffff)) ? 16'hffff : total[15:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_count_r <= '0;
      window_acc_r <= '0;
      power_r <= '0;
      los_r <= 1'b1;
    end else if (!window_ready) begin
      window_count_r <= '0;
    end else if (window_restart) begin
      window_count_r <= '0;
      window_acc_r   <= '0;
    end else if (window_end) begin
      window_count_r <= '0;
      window_acc_r   <= '0;
      for (int l = 0; l < CONVERTERS; l++) power_r[l] <= power_next(window_total[l]);
      if (mean_power < 18'(i_cfg.los_on)) los_r <= 1'b1;
      else if (mean_power > 18'(i_cfg.los_off)) los_r <= 1'b0;
    end else begin
      window_count_r <= window_count_r + 16'd1;
      for (int l = 0; l < CONVERTERS; l++) begin
        window_acc_r[l] <= window_acc_r[l] + WIN_ACC_W'(clock_power[l]);
      end
    end
  end

  assign o_status.los   = los_r;
  assign o_status.power = power_r;

`ifndef SYNTHESIS
  a_window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !window_ready)
      window_count_r <= 16'((1 << i_cfg.los_window) - 1) || $changed(
      i_cfg.los_window
  ));
  a_valid_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> o_valid);
`endif

endmodule
