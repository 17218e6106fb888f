// Ingress loops: gain and IQ correlation statistics, their loops and loss of signal.
module pdsp_ingress_loops
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter int GAIN_W = 16,
    parameter int RHO_W = 16,
    localparam int N = 2 * LANES,
    localparam int MEAS_LOG = $clog2(N + 1) - 1 < 4 ? $clog2(N + 1) - 1 : 4,
    localparam int MEAS = 1 << MEAS_LOG
) (
    input logic i_clk,
    input logic i_rst_n,
    input ingress_cfg_t i_cfg,
    input logic signed [3:0][MEAS-1:0][SAMPLE_W-1:0] i_sample,  // first samples of each output word
    input logic [3:0][15:0] i_clock_power,
    output logic o_valid,
    output logic o_dc_ready,
    output logic [3:0][GAIN_W-1:0] o_gain,
    output logic signed [1:0][RHO_W-1:0] o_rho,
    output ingress_status_t o_status
);

  localparam int CONVERTERS = 4;
  localparam int LATENCY = 9;
  localparam int MEAS_GROUP = MEAS < 4 ? MEAS : 4;
  localparam int MEAS_GROUPS = MEAS / MEAS_GROUP;
  localparam int GAIN_ACC_W = 24;
  localparam int RHO_ACC_W = 24;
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
  logic window_ready;
  logic loop_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LATENCY+1:0], 1'b1};
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_dc_ready = valid_r[1];
  assign window_ready = valid_r[3];
  assign loop_ready = valid_r[LATENCY+2];

  logic [CONVERTERS-1:0][GAIN_ACC_W-1:0] gain_acc_r;
  logic signed [1:0][RHO_ACC_W-1:0] rho_acc_r;

  // LOOP STATISTICS
  logic [CONVERTERS-1:0][MEAS-1:0][SQ_W-1:0] out_square_r;
  logic signed [1:0][MEAS-1:0][SQ_W-1:0] out_cross_r;
  logic [CONVERTERS-1:0][YSUM_W-1:0] out_power_r;
  logic signed [1:0][YSUM_W-1:0] out_corr_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < CONVERTERS; l++) begin
      for (int i = 0; i < MEAS; i++) begin
        out_square_r[l][i] <= SQ_W'($signed(i_sample[l][i]) * $signed(i_sample[l][i]));
      end
    end
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < MEAS; i++) begin
        out_cross_r[p][i] <= SQ_W'($signed(i_sample[2*p][i]) * $signed(i_sample[2*p+1][i]));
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
      window_total[l] = (window_acc_r[l] + WIN_ACC_W'(i_clock_power[l])) >> i_cfg.los_window;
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
        window_acc_r[l] <= window_acc_r[l] + WIN_ACC_W'(i_clock_power[l]);
      end
    end
  end

  // APPLIED VALUES
  for (genvar l = 0; l < CONVERTERS; l++) begin : g_gain_out
    assign o_gain[l] = GAIN_W'(gain_acc_r[l] >> ACC_SHIFT);
  end

  for (genvar p = 0; p < 2; p++) begin : g_rho_out
    assign o_rho[p] = RHO_W'($signed(rho_acc_r[p]) >>> ACC_SHIFT);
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
