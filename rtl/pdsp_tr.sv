// Timing recovery: NCO, Farrow interpolator, gearbox and clock-tone loop.
module pdsp_tr
  import pdsp_pkg::*;
#(
    parameter int LANES = 80
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  tr_cfg_t                  i_cfg,
    input  logic                     i_restart,
    input  logic                     i_hold,
    input  logic                     i_valid,
    input  sample_t    [2*LANES-1:0] i_x,
    input  sample_t    [2*LANES-1:0] i_y,
    input  move_t                    i_move,
    output logic                     o_valid,
    output sample_t    [2*LANES-1:0] o_x,
    output sample_t    [2*LANES-1:0] o_y,
    output move_t                    o_move,
    output tr_status_t               o_status
);

  localparam int N = 2 * LANES;
  localparam int COUNT_W = $clog2(N + 1);
  localparam int STEP_W = 34;
  localparam longint T_NOM = 64'd4325947388;  // round(2^32 * 61.44 / 61.0)
  localparam longint T_LIMIT = 64'd1297784;  // 300 ppm of T_NOM
  localparam int SEL_W = 2;
  localparam int MU_W = 10;
  localparam int DETECT = N < 128 ? N : 128;
  localparam int BLOCK = 16;
  localparam int HISTORY = 5;  // reach of the detector prefilter
  localparam int SUM_W = 33;  // up to 2,048 products of at most 2^20 in a block
  localparam int ERR_W = 12;
  localparam int NORM_W = 34;
  localparam int LOOP_W = 34;
  localparam int WINDOW_ACC_W = 48;
  localparam int LOCK_UPDATES = 16;
  // Blocks per loop update, so that an update spans at most 2,560 output samples.
  localparam int AVERAGE_LOG = $clog2(LANES) < 6 ? 6 - $clog2(LANES) : 0;
  localparam int FLL_SHIFT = $clog2(N * BLOCK) + AVERAGE_LOG + 3;
  localparam int FLL_UPDATES = 32;
  localparam int FLL_RETRY = 8;  // unlocked lock windows before the frequency term runs again
  localparam int GEARS = 2;  // lock windows in a row that narrow the loop

  typedef sample_t [1:0] pair_t;

  // NCO
  logic [STEP_W-1:0] step_r;
  logic fire;
  logic [COUNT_W-1:0] count;
  logic [N-1:0][SEL_W-1:0] sel;
  logic [N-1:0][MU_W-1:0] mu;
  logic signed [23:0] step_offset;

  pdsp_tr_nco #(
      .LANES  (LANES),
      .STEP_W (STEP_W),
      .T_NOM  (T_NOM),
      .T_LIMIT(T_LIMIT),
      .SEL_W  (SEL_W),
      .MU_W   (MU_W)
  ) u_nco (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_step       (step_r),
      .i_valid      (i_valid),
      .o_fire       (fire),
      .o_count      (count),
      .o_sel        (sel),
      .o_mu         (mu),
      .o_step_offset(step_offset)
  );

  // INPUT WINDOW
  // Element 0 is x(-1), elements 1 .. N the word in process, then two of the next.
  pair_t [N-1:0] current_r;
  pair_t edge_r;
  logic primed_r;
  pair_t [N+2:0] window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_r   <= '0;
      primed_r <= 1'b0;
    end else if (i_valid) begin
      edge_r   <= primed_r ? current_r[N-1] : '0;
      primed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int i = 0; i < N; i++) current_r[i] <= {i_x[i], i_y[i]};
      window_r[0] <= edge_r;
      for (int i = 0; i < N; i++) window_r[i+1] <= current_r[i];
      window_r[N+1] <= {i_x[0], i_y[0]};
      window_r[N+2] <= (N > 1) ? {i_x[1], i_y[1]} : {i_x[0], i_y[0]};
    end
  end

  // TAP SELECTION
  logic [COUNT_W-1:0] count_d_r;
  logic [N-1:0][MU_W-1:0] mu_d_r;
  pair_t [N-1:0][3:0] taps_r;

  always_ff @(posedge i_clk) begin
    count_d_r <= count;
    mu_d_r <= mu;
  end

  // Each tap picks among the few window positions that its select reaches, so the
  // multiplexer stays small instead of spanning the whole window.
  for (genvar j = 0; j < N; j++) begin : g_select
    localparam int LO = int'((longint'(j) * (T_NOM - T_LIMIT)) >> 32) - j;

    for (genvar k = 0; k < 4; k++) begin : g_tap
      pair_t [(1<<SEL_W)-1:0] choice;

      for (genvar s = 0; s < (1 << SEL_W); s++) begin : g_choice
        localparam int INDEX = (j + LO + s + k > N + 2) ? N + 2 : j + LO + s + k;
        assign choice[s] = window_r[INDEX];
      end

      always_ff @(posedge i_clk) taps_r[j][k] <= choice[sel[j]];
    end
  end

  // INTERPOLATORS
  localparam int FARROW_DELAY = 6;

  pair_t [N-1:0] interp;
  logic [FARROW_DELAY-1:0][COUNT_W-1:0] count_pipe_r;

  for (genvar j = 0; j < N; j++) begin : g_lane
    for (genvar p = 0; p < 2; p++) begin : g_pol
      logic signed [3:0][SAMPLE_W-1:0] re_taps;
      logic signed [3:0][SAMPLE_W-1:0] im_taps;

      always_comb begin
        for (int k = 0; k < 4; k++) begin
          re_taps[k] = taps_r[j][k][1-p].re;
          im_taps[k] = taps_r[j][k][1-p].im;
        end
      end

      pdsp_tr_farrow #(
          .MU_W(MU_W)
      ) u_re (
          .i_clk   (i_clk),
          .i_taps  (re_taps),
          .i_mu    (mu_d_r[j]),
          .o_sample(interp[j][1-p].re)
      );

      pdsp_tr_farrow #(
          .MU_W(MU_W)
      ) u_im (
          .i_clk   (i_clk),
          .i_taps  (im_taps),
          .i_mu    (mu_d_r[j]),
          .o_sample(interp[j][1-p].im)
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_pipe_r <= '0;
    else count_pipe_r <= {count_pipe_r[FARROW_DELAY-2:0], count_d_r};
  end

  // GEARBOX
  logic word_valid;
  pair_t [N-1:0] word;

  pdsp_tr_gearbox #(
      .LANES(LANES)
  ) u_gearbox (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_count(count_pipe_r[FARROW_DELAY-1]),
      .i_data (interp),
      .o_valid(word_valid),
      .o_data (word)
  );

  assign o_valid = word_valid;

  for (genvar i = 0; i < N; i++) begin : g_out
    assign o_x[i] = word[i][1];
    assign o_y[i] = word[i][0];
  end

  // RE-CENTRE MARK
  // The mark of a word waits for the firing that interpolates that word, which comes with
  // the next input word, and then rides with its count to the gearbox. The gearbox
  // occupancy is mirrored here to give the output lane of the word's first sample.
  localparam int OCC_W = $clog2(N);

  logic word_mark_r;
  logic signed [3:0] word_symbols_r;
  logic [FARROW_DELAY+1:0] mark_pipe_r;
  logic signed [FARROW_DELAY+1:0][3:0] symbols_pipe_r;
  move_t held_move_r;
  move_t out_move_r;
  logic entering;
  logic signed [3:0] entering_symbols;
  logic [OCC_W-1:0] occupancy_r;
  logic [COUNT_W:0] filled;
  logic emit;

  assign entering = mark_pipe_r[FARROW_DELAY+1];
  assign entering_symbols = symbols_pipe_r[FARROW_DELAY+1];
  assign filled = (COUNT_W + 1)'(occupancy_r) + (COUNT_W + 1)'(count_pipe_r[FARROW_DELAY-1]);
  assign emit = filled >= (COUNT_W + 1)'(N);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_mark_r <= 1'b0;
      mark_pipe_r <= '0;
      held_move_r <= '0;
      out_move_r  <= '0;
      occupancy_r <= '0;
    end else begin
      if (i_valid) word_mark_r <= i_move.valid;
      mark_pipe_r <= {mark_pipe_r[FARROW_DELAY:0], i_valid && word_mark_r};
      occupancy_r <= emit ? OCC_W'(filled - (COUNT_W + 1)'(N)) : OCC_W'(filled);

      out_move_r  <= '0;
      if (entering) begin
        if (emit) begin
          out_move_r.valid   <= 1'b1;
          out_move_r.symbols <= entering_symbols;
          out_move_r.lane    <= 8'(occupancy_r);
        end else begin
          held_move_r.valid   <= 1'b1;
          held_move_r.symbols <= entering_symbols;
          held_move_r.lane    <= 8'(occupancy_r);
        end
      end else if (held_move_r.valid && emit) begin
        out_move_r  <= held_move_r;
        held_move_r <= '0;
      end
    end
    if (i_valid) word_symbols_r <= i_move.symbols;
    symbols_pipe_r <= {symbols_pipe_r[FARROW_DELAY:0], word_symbols_r};
  end

  assign o_move = out_move_r;

  // TIMING DETECTOR
  // The prefilter of the detector reaches HISTORY samples back from element 0, across
  // as many earlier words as that takes.
  pair_t [HISTORY-1:0] history_r;
  pair_t [DETECT-1:0] detect_data;
  pair_t [HISTORY-1:0] detect_history;
  logic block_valid;
  logic signed [7:0][SUM_W-1:0] block_sums;

  for (genvar i = 0; i < HISTORY; i++) begin : g_history
    pair_t next;

    if (i + N < HISTORY) begin : g_older
      assign next = history_r[i+N];
    end else begin : g_word
      assign next = word[i+N-HISTORY];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) history_r[i] <= '0;
      else if (word_valid) history_r[i] <= next;
    end
  end

  always_comb begin
    for (int m = 0; m < DETECT; m++) detect_data[m] = {word[m][0], word[m][1]};
    for (int i = 0; i < HISTORY; i++) detect_history[i] = {history_r[i][0], history_r[i][1]};
  end

  pdsp_tr_ted #(
      .DETECT (DETECT),
      .BLOCK  (BLOCK),
      .SUM_W  (SUM_W),
      .HISTORY(HISTORY)
  ) u_ted (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_restart),
      .i_valid  (word_valid),
      .i_data   (detect_data),
      .i_history(detect_history),
      .o_valid  (block_valid),
      .o_sums   (block_sums)
  );

  logic norm_valid;
  logic [NORM_W-1:0] norm;
  logic error_valid;
  logic signed [ERR_W-1:0] error;
  logic tone;

  pdsp_tr_det #(
      .SUM_W  (SUM_W),
      .ERR_W  (ERR_W),
      .NORM_W (NORM_W),
      .AVERAGE(1 << AVERAGE_LOG)
  ) u_det (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_restart),
      .i_valid     (block_valid),
      .i_sums      (block_sums),
      .o_norm_valid(norm_valid),
      .o_norm      (norm),
      .o_valid     (error_valid),
      .o_error     (error),
      .o_tone      (tone)
  );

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

  assign scaled_error = LOOP_W'(error) <<< 20;
  assign update = error_valid && tone;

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
  // drives the integrator. It measures the frequency error while the phase still
  // slips, which the phase error alone cannot do at 80 lanes.
  always_comb begin
    error_step = error - last_error_r;
    frequency_term = (LOOP_W'(error_step) <<< 20) >>> FLL_SHIFT;
    if (!last_valid_r || lock_r || frequency_done_r) frequency_term = '0;
  end

  // The frequency term stops after its first FLL_UPDATES updates. Left on, it acts
  // against the integrator while the phase error decays and delays the lock. With a weak
  // tone its noise can leave the loop too far off to pull in, so it runs again after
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
        last_error_r <= error;
        last_valid_r <= 1'b1;
      end else if (error_valid) begin
        last_valid_r <= 1'b0;
      end
      if (update_r) step_r <= STEP_W'(T_NOM) + STEP_W'(clamp(integral_r - proportional_r));
    end
  end

  // LOCK
  // Lock is kept until the error sum reaches twice the threshold. A weak tone gives a
  // mean error close to the threshold, and the gain change at every toggle would undo
  // the quieter loop.
  function automatic logic [ERR_W-1:0] magnitude(input logic signed [ERR_W-1:0] value);
    return value[ERR_W-1] ? ERR_W'(-value) : ERR_W'(value);
  endfunction

  logic [$clog2(LOCK_UPDATES)-1:0] lock_count_r;
  logic [ERR_W+$clog2(LOCK_UPDATES)-1:0] lock_sum_r;
  logic [ERR_W+$clog2(LOCK_UPDATES)-1:0] lock_total;

  // A block without a clock tone counts as half a sample of error.
  assign lock_total = lock_sum_r + (ERR_W + $clog2(
      LOCK_UPDATES
  ))'(tone ? magnitude(
      error
  ) : ERR_W'(1 << (ERR_W - 1)));

  assign frequency_retry = error_valid && lock_count_r == '1 && !lock_r && frequency_done_r
      && unlocked_windows_r == '1 && 32'(lock_total) >= 32'(i_cfg.lock_thresh);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart || i_hold) begin
      unlocked_windows_r <= '0;
    end else if (error_valid && lock_count_r == '1) begin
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
    end else if (error_valid) begin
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
    metric_sum = (WINDOW_ACC_W + 1)'(metric_acc_r) + (WINDOW_ACC_W + 1)'(norm);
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
      if (norm_valid) begin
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

  // STATUS
  assign o_status.lock = lock_r;
  assign o_status.ratio_offset = step_offset;
  assign o_status.metric = metric_r;
  assign o_status.metric_valid = metric_valid_r;

`ifndef SYNTHESIS
  a_metric_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) metric_valid_r |=> !metric_valid_r);
  a_hold_nominal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |=> step_r == STEP_W'(T_NOM));
  a_idle_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fire |-> count == '0);
  a_frequency_term_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frequency_done_r |-> frequency_term == '0);
  a_move_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_move.valid |-> i_valid && i_move.lane == '0);
  a_move_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entering |-> !held_move_r.valid);
  a_move_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_move.valid |-> o_valid);
`endif

endmodule
