// Second-order timing loop with its frequency term, lock detector and clock-tone metric.
module pdsp_tr_loop
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter int STEP_W = 34,
    parameter longint T_NOM = 64'd4325947388,
    parameter longint T_LIMIT = 64'd1297784,
    parameter int BLOCK = 16,
    parameter int ERR_W = 12,
    parameter int NORM_W = 34
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  tr_cfg_t                  i_cfg,
    input  logic                     i_restart,
    input  logic                     i_hold,
    input  logic                     i_error_valid,
    input  logic signed [ ERR_W-1:0] i_error,
    input  logic                     i_tone,
    input  logic                     i_norm_valid,
    input  logic        [NORM_W-1:0] i_norm,
    output logic        [STEP_W-1:0] o_step,
    output logic                     o_lock,
    output logic        [      31:0] o_metric,
    output logic                     o_metric_valid
);

  localparam int N = 2 * LANES;
  localparam int LOOP_W = 34;
  localparam int WINDOW_ACC_W = 48;
  localparam int LOCK_UPDATES = 16;
  // Blocks per loop update, so that an update spans at most 2,560 output samples.
  localparam int AVERAGE_LOG = $clog2(LANES) < 6 ? 6 - $clog2(LANES) : 0;
  localparam int FLL_SHIFT = $clog2(N * BLOCK) + AVERAGE_LOG + 3;
  localparam int FLL_UPDATES = 32;
  localparam int FLL_RETRY = 8;  // unlocked lock windows before the frequency term runs again
  localparam int GEARS = 2;  // lock windows in a row that narrow the loop

  logic [STEP_W-1:0] step_r;

  // LOOP FILTER
  // Two clocks per update: integrator first, then the clamped step offset.
  function automatic logic signed [LOOP_W-1:0] clamp(input logic signed [LOOP_W-1:0] value);
    if (value > LOOP_W'(T_LIMIT)) return LOOP_W'(T_LIMIT);
    if (value < -LOOP_W'(T_LIMIT)) return -LOOP_W'(T_LIMIT);
    return value;
  endfunction

  logic signed [LOOP_W-1:0] scaled_error;
  logic signed [LOOP_W-1:0] integral_r;
  logic signed [LOOP_W-1:0] proportional_r;
  logic update_r;
  logic signed [ERR_W-1:0] last_error_r;
  logic last_valid_r;
  logic signed [ERR_W-1:0] error_step;
  logic signed [LOOP_W-1:0] frequency_term;
  logic lock_r;
  logic [1:0] gear_r;
  logic frequency_done_r;
  logic frequency_retry;
  logic [$clog2(FLL_RETRY)-1:0] unlocked_windows_r;
  logic [$clog2(FLL_UPDATES)-1:0] frequency_updates_r;
  logic update;
  logic [5:0] kp_total_r;
  logic [5:0] ki_total_r;

  assign scaled_error = LOOP_W'(i_error) <<< 20;
  assign update = i_error_valid && i_tone;

  // kp_shift counts per block and an update spans 2^AVERAGE_LOG blocks. ki_shift is
  // applied as it is, which keeps the damping near 0.7 at every lane count. Each gear
  // halves both gains, which takes the detector noise off the step, and the first gear
  // lets the phase settle before the second slows the loop further. The sums are
  // registered so that they never share a clock with the wide shifts they feed.
  always_ff @(posedge i_clk) begin
    kp_total_r <= 6'(i_cfg.kp_shift) + 6'(AVERAGE_LOG) + 6'(gear_r);
    ki_total_r <= 6'(i_cfg.ki_shift) + 6'(gear_r);
  end

  // Until lock the step between consecutive errors, wrapped to half a turn, also
  // drives the integrator. It measures the frequency i_error while the phase still
  // slips, which the phase i_error alone cannot do at 80 lanes.
  always_comb begin
    error_step = i_error - last_error_r;
    frequency_term = (LOOP_W'(error_step) <<< 20) >>> FLL_SHIFT;
    if (!last_valid_r || lock_r || frequency_done_r) frequency_term = '0;
  end

  // The frequency term stops after its first FLL_UPDATES updates. Left on, it acts
  // against the integrator while the phase i_error decays and delays the lock. With a weak
  // i_tone its noise can leave the loop too far off to pull in, so it runs again after
  // FLL_RETRY lock windows in a row have ended unlocked.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || i_hold || frequency_retry) begin
      frequency_updates_r <= '0;
      frequency_done_r <= 1'b0;
    end else if (update && !frequency_done_r) begin
      frequency_updates_r <= frequency_updates_r + 1'b1;
      if (frequency_updates_r == '1) frequency_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || i_hold) begin
      integral_r <= '0;
      proportional_r <= '0;
      update_r <= 1'b0;
      last_valid_r <= 1'b0;
      last_error_r <= '0;
      step_r <= STEP_W'(T_NOM);
    end else begin
      update_r <= update;
      if (update) begin
        integral_r <= clamp(integral_r - (scaled_error >>> ki_total_r) - frequency_term);
        proportional_r <= scaled_error >>> kp_total_r;
        last_error_r <= i_error;
        last_valid_r <= 1'b1;
      end else if (i_error_valid) begin
        last_valid_r <= 1'b0;
      end
      if (update_r) step_r <= STEP_W'(T_NOM) + STEP_W'(clamp(integral_r - proportional_r));
    end
  end

  // LOCK
  // Lock is kept until the i_error sum reaches twice the threshold. A weak i_tone gives a
  // mean i_error close to the threshold, and the gain change at every toggle would undo
  // the quieter loop.
  function automatic logic [ERR_W-1:0] magnitude(input logic signed [ERR_W-1:0] value);
    return value[ERR_W-1] ? ERR_W'(-value) : ERR_W'(value);
  endfunction

  logic [$clog2(LOCK_UPDATES)-1:0] lock_count_r;
  logic [ERR_W+$clog2(LOCK_UPDATES)-1:0] lock_sum_r;
  logic [ERR_W+$clog2(LOCK_UPDATES)-1:0] lock_total;

  // A block without a clock i_tone counts as half a sample of i_error.
  assign lock_total = lock_sum_r + (ERR_W + $clog2(
      LOCK_UPDATES
  ))'(i_tone ? magnitude(
      i_error
  ) : ERR_W'(1 << (ERR_W - 1)));

  assign frequency_retry = i_error_valid && lock_count_r == '1 && !lock_r && frequency_done_r
      && unlocked_windows_r == '1 && 32'(lock_total) >= 32'(i_cfg.lock_thresh);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || i_hold) begin
      unlocked_windows_r <= '0;
    end else if (i_error_valid && lock_count_r == '1) begin
      if (lock_r || !frequency_done_r || 32'(lock_total) < 32'(i_cfg.lock_thresh))
        unlocked_windows_r <= '0;
      else unlocked_windows_r <= unlocked_windows_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      lock_count_r <= '0;
      lock_sum_r <= '0;
      lock_r <= 1'b0;
      gear_r <= '0;
    end else if (i_error_valid) begin
      lock_count_r <= lock_count_r + 1'b1;
      if (lock_count_r == '1) begin
        lock_sum_r <= '0;
        if (32'(lock_total) < (lock_r ? 32'(i_cfg.lock_thresh) << 1 : 32'(i_cfg.lock_thresh))) begin
          lock_r <= 1'b1;
          if (gear_r != 2'(GEARS)) gear_r <= gear_r + 2'd1;
        end else begin
          lock_r <= 1'b0;
          gear_r <= '0;
        end
      end else begin
        lock_sum_r <= lock_total;
      end
    end
  end

  // CLOCK-TONE METRIC
  logic [4:0] window_log;
  logic [26:0] window_blocks;
  logic [26:0] metric_count_r;
  logic [WINDOW_ACC_W-1:0] metric_acc_r;
  logic [WINDOW_ACC_W:0] metric_sum;
  logic [WINDOW_ACC_W-1:0] metric_total;
  logic [31:0] metric_r;
  logic metric_valid_r;

  always_comb begin
    window_log = (i_cfg.metric_window < 5'd4) ? 5'd0 : i_cfg.metric_window - 5'd4;
    window_blocks = 27'(1) << window_log;
    metric_sum = (WINDOW_ACC_W + 1)'(metric_acc_r) + (WINDOW_ACC_W + 1)'(i_norm);
    metric_total = metric_sum[WINDOW_ACC_W] ? '1 : metric_sum[WINDOW_ACC_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      metric_count_r <= '0;
      metric_acc_r   <= '0;
      metric_valid_r <= 1'b0;
      if (!i_rst_n) metric_r <= '0;
    end else begin
      metric_valid_r <= 1'b0;
      if (i_norm_valid) begin
        if (metric_count_r == window_blocks - 27'd1) begin
          logic [WINDOW_ACC_W-1:0] mean;
          mean = metric_total >> window_log;
          metric_r <= (mean > WINDOW_ACC_W'(32'hffff_ffff)) ? 32'hffff_ffff : mean[31:0];
          metric_valid_r <= 1'b1;
          metric_count_r <= '0;
          metric_acc_r <= '0;
        end else if (metric_count_r > window_blocks - 27'd1) begin
          // A commit has shortened the window to no more blocks than are already summed.
          // The window ends here without a metric, because its sum would read high for the scan.
          metric_count_r <= '0;
          metric_acc_r   <= '0;
        end else begin
          metric_count_r <= metric_count_r + 27'd1;
          metric_acc_r   <= metric_total;
        end
      end
    end
  end

  assign o_step = step_r;
  assign o_lock = lock_r;
  assign o_metric = metric_r;
  assign o_metric_valid = metric_valid_r;

`ifndef SYNTHESIS
  a_metric_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) metric_valid_r |=> !metric_valid_r);
  a_hold_nominal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |=> step_r == STEP_W'(T_NOM));
  a_frequency_term_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frequency_done_r |-> frequency_term == '0);
`endif

endmodule
