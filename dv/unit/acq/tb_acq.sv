// Sequencer test against a behavioural model of the units' status.
module tb_acq;
  import pdsp_pkg::*;

  parameter bit ENABLE_CDC = 1'b1;

  localparam int WATCHDOG_LIMIT = 4000;
  localparam int MAX_CYCLES = 2000000;
  localparam int TRUE_DISP = 13370;
  localparam int SCAN_DONE_CODE = 5;  // scan state of pdsp_acq holding the result
  localparam int SCAN_MEASURE_CODE = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  acq_cfg_t cfg;
  status_t status;
  acq_ctrl_t ctrl;
  acq_status_t acq_status;

  always #1 clk = ~clk;

  pdsp_acq #(
      .ENABLE_CDC(ENABLE_CDC)
  ) dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cfg   (cfg),
      .i_status(status),
      .o_ctrl  (ctrl),
      .o_status(acq_status)
  );

  // UNIT MODELS
  // Each unit answers after a fixed time, and the test can block an answer to
  // drive a watchdog.
  disp_t active_disp;
  disp_t pending_disp;
  disp_t pending_mask;
  int swap_timer;
  int carrier_timer;
  int carrier_swap_timer;
  int carrier_starts;
  int metric_shift;  // the signal power halves once the scan steps back for its fine pass
  int metric_timer;
  int tr_timer;
  int tr_stale;
  int eq_timer;
  int foe_timer;
  int frame_timer;
  bit block_eq;
  bit block_frame;
  bit block_swap;
  bit block_dd;
  bit block_tr;
  bit block_foe;
  bit block_metric;
  int restarts_tr, restarts_eq, restarts_foe, restarts_frame;

  function automatic logic [31:0] metric_of(input disp_t disp);
    longint error;
    error = longint'(disp) - TRUE_DISP;
    if (error < 0) error = -error;
    return (error > 60000) ? 32'd0 : 32'(60000 - error);
  endfunction

  always_ff @(posedge clk) begin
    status.cdc.swap <= 1'b0;
    status.cdc.carrier_done <= 1'b0;
    status.tr.metric_valid <= 1'b0;

    // cdc carrier bin: measured 40 clocks after the start, a bank with it 12 clocks later
    if (rst_n && ctrl.carrier_start) begin
      carrier_starts++;
      carrier_timer <= 40;
    end else if (carrier_timer > 0) begin
      carrier_timer <= carrier_timer - 1;
      if (carrier_timer == 1) begin
        status.cdc.carrier_done <= 1'b1;
        status.cdc.carrier_bin  <= carrier_t'(7 * carrier_starts - 30);
      end
    end
    if (carrier_swap_timer > 0) begin
      carrier_swap_timer <= carrier_swap_timer - 1;
      if (carrier_swap_timer == 1) status.cdc.active_carrier <= status.cdc.carrier_bin;
    end else if (status.cdc.active_carrier != status.cdc.carrier_bin) begin
      carrier_swap_timer <= 12;
    end

    // cdc: a new dispersion swaps in after 12 clocks
    if (ctrl.use_scan && (ctrl.scan_disp != pending_disp || ctrl.scan_mask != pending_mask) &&
        !block_swap) begin
      if ($signed(ctrl.scan_disp) < $signed(pending_disp) && swap_timer == 0) metric_shift <= 1;
      pending_disp <= ctrl.scan_disp;
      pending_mask <= ctrl.scan_mask;
      swap_timer   <= 12;
    end else if (swap_timer > 0) begin
      swap_timer <= swap_timer - 1;
      if (swap_timer == 1) begin
        active_disp <= pending_disp;
        status.cdc.active_disp <= pending_disp;
        status.cdc.active_mask <= pending_mask;
        status.cdc.swap <= 1'b1;
      end
    end

    // tr: metric every 64 clocks, lock 200 clocks after the hold is released
    metric_timer <= (metric_timer == 63) ? 0 : metric_timer + 1;
    if (metric_timer == 63 && !block_metric) begin
      status.tr.metric_valid <= 1'b1;
      status.tr.metric <= metric_of(active_disp) >> metric_shift;
    end
    // A hold keeps the lock as it is, and a restart clears it three clocks late.
    if (!rst_n) begin
      tr_timer <= 200;
      tr_stale <= 0;
      status.tr.lock <= 1'b0;
    end else if (ctrl.tr_restart) begin
      restarts_tr++;
      tr_timer <= 200;
      tr_stale <= 3;
    end else if (tr_stale > 0) begin
      tr_stale <= tr_stale - 1;
      if (tr_stale == 1) status.tr.lock <= 1'b0;
    end else if (ctrl.tr_hold) begin
      tr_timer <= 200;
    end else if (tr_timer > 0) begin
      tr_timer <= tr_timer - 1;
    end else if (!block_tr) begin
      status.tr.lock <= 1'b1;
    end

    // eq: converged 300 clocks after a restart, DD 50 clocks after it is allowed
    if (ctrl.eq_restart || status.eq.diverged) begin
      if (ctrl.eq_restart) restarts_eq++;
      eq_timer <= 300;
      status.eq.converged <= 1'b0;
      status.eq.dd <= 1'b0;
    end else if (ctrl.eq_freeze || block_eq) begin
      status.eq.converged <= 1'b0;
    end else if (eq_timer > 0) begin
      eq_timer <= eq_timer - 1;
    end else begin
      status.eq.converged <= 1'b1;
      status.eq.dd <= ctrl.eq_dd && !block_dd;
    end

    // foe: lock 150 clocks after a restart
    if (ctrl.foe_restart) begin
      restarts_foe++;
      foe_timer <= 150;
      status.foe.lock <= 1'b0;
    end else if (foe_timer > 0) begin
      foe_timer <= foe_timer - 1;
    end else if (!block_foe) begin
      status.foe.lock <= 1'b1;
    end

    // frame: lock 400 clocks after a restart
    if (ctrl.frame_restart) begin
      restarts_frame++;
      frame_timer <= 400;
      status.frame.lock <= 1'b0;
    end else if (frame_timer > 0) begin
      frame_timer <= frame_timer - 1;
    end else if (!block_frame) begin
      status.frame.lock <= 1'b1;
    end
  end

  // HELPERS
  int cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $error("watchdog: no progress after %0d cycles", cycle);
      $fatal(1);
    end
  end

  int failures = 0;

  stage_e carrier_stage_before;

  always @(posedge clk) begin
    carrier_stage_before <= stage_e'(acq_status.stage);
    if (rst_n && ctrl.carrier_start && acq_status.stage != STAGE_SCAN) begin
      $error("carrier measurement started outside the scan stage");
      failures++;
    end
    if (rst_n && ENABLE_CDC && carrier_stage_before == STAGE_SCAN && acq_status.stage == STAGE_TIMING &&
        status.cdc.active_carrier != status.cdc.carrier_bin) begin
      $error("timing started before the bank with the carrier bin");
      failures++;
    end
  end

  bit saw_scan;

  int watchdog_pulses;
  int watchdog_pulses_scan;
  int watchdog_pulses_track;
  int restart_pulses;

  always @(posedge clk) begin
    if (acq_status.stage == STAGE_SCAN) saw_scan = 1'b1;
    if (rst_n && acq_status.watchdog) begin
      watchdog_pulses++;
      if (acq_status.stage == STAGE_SCAN) watchdog_pulses_scan++;
      if (acq_status.stage == STAGE_TRACK) watchdog_pulses_track++;
    end
    if (rst_n && acq_status.restart) restart_pulses++;
  end

  // SCAN MASK
  // While a candidate is measured, cdc must hold it with the mask of the range's largest
  // dispersion, limited to 20,000 ps/nm. The result gets its own mask.
  int mask_errors;
  int masked_measures;

  function automatic int scan_mask_of(input acq_cfg_t setting);
    int low;
    int high;
    low  = (int'(setting.scan_min) < 0) ? -int'(setting.scan_min) : int'(setting.scan_min);
    high = (int'(setting.scan_max) < 0) ? -int'(setting.scan_max) : int'(setting.scan_max);
    if (low > high) high = low;
    return (high > 20000) ? 20000 : high;
  endfunction

  always @(posedge clk) begin
    if (rst_n && acq_status.stage == STAGE_SCAN && int'(dut.scan_r) == SCAN_MEASURE_CODE &&
        !dut.scan_changed) begin
      masked_measures++;
      if (int'(ctrl.scan_mask) != scan_mask_of(
              cfg
          ) || int'(status.cdc.active_mask) != scan_mask_of(
              cfg
          ) || status.cdc.active_disp != ctrl.scan_disp) begin
        mask_errors++;
        $error("candidate %0d measured with mask %0d (cdc %0d), range %0d to %0d",
               int'(ctrl.scan_disp), int'(ctrl.scan_mask), int'(status.cdc.active_mask),
               int'(cfg.scan_min), int'(cfg.scan_max));
      end
    end
  end

  // EXIT RULE
  // A stage is left on its unit's status only once that status has been low since
  // the unit's last restart.
  bit [STAGE_FRAME:STAGE_TIMING] low_since_restart;
  int stage_before;
  int early_exits;

  always @(posedge clk) begin
    if (!rst_n) begin
      low_since_restart <= '0;
      stage_before <= int'(STAGE_SCAN);
    end else begin
      if (int'(acq_status.stage) == stage_before + 1 && stage_before != int'(STAGE_SCAN) &&
          !low_since_restart[stage_before]) begin
        early_exits++;
        $error("stage %0d left before its status was seen low after a restart", stage_before);
      end
      stage_before <= int'(acq_status.stage);
      low_since_restart[STAGE_TIMING] <= ctrl.tr_restart ? 1'b0 :
          low_since_restart[STAGE_TIMING] || !status.tr.lock;
      low_since_restart[STAGE_CMA] <= (ctrl.eq_restart || status.eq.diverged) ? 1'b0 :
          low_since_restart[STAGE_CMA] || !status.eq.converged;
      low_since_restart[STAGE_FREQ] <= ctrl.foe_restart ? 1'b0 :
          low_since_restart[STAGE_FREQ] || !status.foe.lock;
      low_since_restart[STAGE_DD] <= (ctrl.eq_restart || status.eq.diverged) ? 1'b0 :
          low_since_restart[STAGE_DD] || !status.eq.dd;
      low_since_restart[STAGE_FRAME] <= ctrl.frame_restart ? 1'b0 :
          low_since_restart[STAGE_FRAME] || !status.frame.lock;
    end
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      failures++;
      $error("check failed: %s (stage %0d)", what, acq_status.stage);
    end
  endtask

  task automatic wait_stage(input stage_e stage, input int limit);
    int waited = 0;
    while (acq_status.stage != stage && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(acq_status.stage == stage, $sformatf("reached stage %0d within %0d clocks", stage, limit
          ));
  endtask

  // Event pulses are driven between clock edges to avoid racing the models
  task automatic pulse_diverged();
    @(negedge clk) status.eq.diverged = 1'b1;
    @(negedge clk) status.eq.diverged = 1'b0;
  endtask

  task automatic pulse_foe_lost();
    @(negedge clk) status.foe.lock_lost = 1'b1;
    @(negedge clk) status.foe.lock_lost = 1'b0;
  endtask

  task automatic pulse_frame_lost();
    @(negedge clk) status.frame.lock_lost = 1'b1;
    @(negedge clk) status.frame.lock_lost = 1'b0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    status = '0;
    active_disp = '0;
    pending_disp = '0;
    pending_mask = '0;
    swap_timer = 0;
    carrier_timer = 0;
    carrier_swap_timer = 0;
    carrier_starts = 0;
    metric_shift = 0;
    metric_timer = 0;
    block_eq = 1'b0;
    block_frame = 1'b0;
    block_swap = 1'b0;
    block_dd = 1'b0;
    block_tr = 1'b0;
    block_foe = 1'b0;
    block_metric = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  endtask

  // TEST
  initial begin
    cfg = '0;
    cfg.scan_min = -disp_t'(20000);
    cfg.scan_max = disp_t'(20000);
    cfg.coarse_step = 16'd2000;
    cfg.fine_step = 16'd200;
    cfg.settle = 16'd20;
    cfg.watchdog = 20'(WATCHDOG_LIMIT);
    reset_dut();

    // Full acquisition with a scan
    check(ctrl.tr_hold && ctrl.eq_freeze, "timing held and equalizer frozen from reset");
    wait_stage(STAGE_TRACK, 200000);
    if (ENABLE_CDC) begin
      check(ctrl.use_scan, "scan result in use");
      check(acq_status.scan_result - TRUE_DISP <= 200 && TRUE_DISP - acq_status.scan_result <= 200,
            $sformatf(
            "scan result %0d within the fine step of %0d", acq_status.scan_result, TRUE_DISP));
      check(ctrl.scan_disp == acq_status.scan_result, "scan result driven to cdc");
      check(ctrl.scan_mask == acq_status.scan_result, "scan result driven with its own mask");
      check(status.cdc.active_mask == acq_status.scan_result, "cdc left the scan on the own mask");
    end else begin
      check(!ctrl.use_scan, "scan skipped without cdc");
    end
    check(ctrl.eq_dd && !ctrl.eq_freeze && !ctrl.tr_hold, "tracking outputs");
    check(acq_status.tracking, "tracking flag");
    check(carrier_starts == (ENABLE_CDC ? 1 : 0), $sformatf(
          "%0d carrier measurements in the first acquisition", carrier_starts));
    check(status.cdc.active_carrier == status.cdc.carrier_bin, "measured carrier bin in use");

    // Frequency-lock loss restarts only the estimator
    begin
      int eq_before, frame_before, foe_before;
      eq_before = restarts_eq;
      frame_before = restarts_frame;
      foe_before = restarts_foe;
      pulse_foe_lost();
      repeat (4) @(posedge clk);
      check(restarts_foe == foe_before + 1, "foe restarted once on lock loss");
      check(restarts_eq == eq_before && restarts_frame == frame_before, "eq and frame untouched");
      check(acq_status.stage == STAGE_TRACK, "still tracking after foe lock loss");
    end

    // A bound restart of foe is handled like a lock loss
    begin
      int eq_before, frame_before, foe_before;
      eq_before = restarts_eq;
      frame_before = restarts_frame;
      foe_before = restarts_foe;
      @(negedge clk) status.foe.bound_restart = 1'b1;
      @(negedge clk) status.foe.bound_restart = 1'b0;
      repeat (4) @(posedge clk);
      check(restarts_foe == foe_before + 1, "foe restarted once on a bound restart");
      check(restarts_eq == eq_before && restarts_frame == frame_before,
            "eq and frame untouched by a bound restart");
      check(acq_status.stage == STAGE_TRACK, "still tracking after a bound restart");
    end

    // The watchdog is stopped in tracking, so even a short limit never expires
    begin
      int pulses_before;
      pulses_before = watchdog_pulses;
      cfg.watchdog  = 20'd50;
      repeat (1000) @(posedge clk);
      check(watchdog_pulses == pulses_before && watchdog_pulses_track == 0,
            "no watchdog pulse in tracking");
      check(acq_status.stage == STAGE_TRACK, "still tracking with a short watchdog");
      cfg.watchdog = 20'(WATCHDOG_LIMIT);
    end

    // Frame loss restarts only the frame search
    begin
      int foe_before, frame_before;
      foe_before   = restarts_foe;
      frame_before = restarts_frame;
      pulse_frame_lost();
      repeat (3) @(posedge clk);
      check(acq_status.stage == STAGE_FRAME, "frame search after frame loss");
      check(restarts_frame == frame_before + 1 && restarts_foe == foe_before,
            "only frame restarted");
      wait_stage(STAGE_TRACK, 2000);
    end

    // Frame loss with timing lost as well goes back to timing
    begin
      int tr_before, frame_before;
      tr_before    = restarts_tr;
      frame_before = restarts_frame;
      block_tr = 1'b1;
      @(negedge clk) status.tr.lock = 1'b0;
      pulse_frame_lost();
      repeat (3) @(posedge clk);
      check(acq_status.stage == STAGE_TIMING && !ctrl.eq_dd && ctrl.eq_freeze,
            "timing after frame loss with timing unlocked");
      check(restarts_tr == tr_before + 1, "timing restarted after frame loss without its lock");
      block_tr = 1'b0;
      wait_stage(STAGE_TRACK, 5000);
      check(restarts_frame == frame_before + 1, "frame restarted on the way back to tracking");
    end

    // Divergence restarts CMA and what follows
    begin
      int foe_before, frame_before;
      foe_before   = restarts_foe;
      frame_before = restarts_frame;
      pulse_diverged();
      repeat (3) @(posedge clk);
      check(acq_status.stage == STAGE_CMA && !ctrl.eq_dd, "CMA after divergence");
      check(restarts_foe == foe_before + 1 && restarts_frame == frame_before + 1,
            "foe and frame restarted after divergence");
      wait_stage(STAGE_TRACK, 5000);
    end

    // Frame watchdog twice escalates to the frequency estimator
    begin
      int foe_before;
      block_frame = 1'b1;
      pulse_frame_lost();
      wait_stage(STAGE_FRAME, 10);
      foe_before = restarts_foe;
      repeat (WATCHDOG_LIMIT + 10) @(posedge clk);
      check(restarts_foe == foe_before, "no foe restart at the first frame expiry");
      repeat (WATCHDOG_LIMIT + 10) @(posedge clk);
      check(restarts_foe == foe_before + 1, "foe restarted at the second frame expiry");
      block_frame = 1'b0;
      wait_stage(STAGE_TRACK, 5000);
    end

    // CMA watchdog twice goes back to the scan
    begin
      block_eq = 1'b1;
      pulse_diverged();
      wait_stage(STAGE_CMA, 10);
      saw_scan = 1'b0;
      repeat (WATCHDOG_LIMIT + 10) @(posedge clk);
      check(acq_status.stage == STAGE_CMA && !saw_scan, "still CMA after the first expiry");
      repeat (WATCHDOG_LIMIT + 10) @(posedge clk);
      check(saw_scan, "back to the scan after the second CMA expiry");

      // the escalation clears the count, so the next expiry restarts CMA only
      wait_stage(STAGE_CMA, 200000);
      saw_scan = 1'b0;
      repeat (WATCHDOG_LIMIT + 10) @(posedge clk);
      check(acq_status.stage == STAGE_CMA && !saw_scan,
            "first expiry after the escalation stays in CMA");
      repeat (WATCHDOG_LIMIT + 10) @(posedge clk);
      check(saw_scan, "second expiry after the escalation goes back to the scan");
      block_eq = 1'b0;
      wait_stage(STAGE_TRACK, 200000);
    end

    // A limit lowered below the running count expires in the next clock
    begin
      int pulses_before, eq_before;
      cfg.watchdog = '0;
      block_eq = 1'b1;
      pulse_diverged();
      wait_stage(STAGE_CMA, 10);
      pulses_before = watchdog_pulses;
      repeat (3000) @(posedge clk);
      check(watchdog_pulses == pulses_before && acq_status.stage == STAGE_CMA,
            "no expiry with the watchdog disabled");
      eq_before = restarts_eq;
      @(negedge clk) cfg.watchdog = 20'd1000;
      repeat (3) @(posedge clk);
      check(watchdog_pulses == pulses_before + 1, "expiry at once after lowering the limit");
      check(restarts_eq == eq_before + 1 && acq_status.stage == STAGE_CMA,
            "equalizer restarted, stage kept");
      cfg.watchdog = 20'(WATCHDOG_LIMIT);
      block_eq = 1'b0;
      wait_stage(STAGE_TRACK, 200000);
    end

    // LOS holds everything and restarts from the scan once the signal returns
    begin
      int tr_before, frame_before, restart_before, carrier_before;
      tr_before = restarts_tr;
      frame_before = restarts_frame;
      restart_before = restart_pulses;
      carrier_before = carrier_starts;
      @(negedge clk) status.ingress.los = 1'b1;
      repeat (3) @(posedge clk);
      check(restarts_frame == frame_before + 1, "frame search restarted when LOS is asserted");
      check(!status.frame.lock, "frame lock dropped at the LOS edge");
      check(restart_pulses == restart_before + 1, "restart pulse at the LOS edge");
      check(ctrl.tr_hold && ctrl.eq_freeze && !ctrl.eq_dd, "held during LOS");
      check(!acq_status.tracking, "not tracking during LOS");
      repeat (100) @(posedge clk);
      @(negedge clk) status.ingress.los = 1'b0;
      repeat (3) @(posedge clk);
      check(restarts_tr == tr_before + 1, "timing restarted when LOS clears");
      check(acq_status.stage == STAGE_SCAN || !ENABLE_CDC, "scan after LOS");
      repeat (2) @(posedge clk);
      check(carrier_starts == carrier_before + (ENABLE_CDC ? 1 : 0),
            "carrier measured again when LOS clears");

      // a result that cdc never takes expires the watchdog and the scan starts over
      if (ENABLE_CDC) begin
        int pulses_before, waited;
        while (int'(dut.scan_r) != SCAN_DONE_CODE) @(posedge clk);
        block_swap = 1'b1;
        pulses_before = watchdog_pulses_scan;
        waited = 0;
        while (watchdog_pulses_scan == pulses_before && waited < WATCHDOG_LIMIT + 50) begin
          @(posedge clk);
          waited++;
        end
        check(watchdog_pulses_scan == pulses_before + 1,
              "watchdog expiry while waiting for the result to be taken");
        check(acq_status.stage == STAGE_SCAN, "scan restarted, not left");
        block_swap = 1'b0;
      end
      wait_stage(STAGE_TRACK, 200000);
    end

    // A hold bit keeps the sequencer out of its stage
    begin
      cfg.hold[STAGE_DD] = 1'b1;
      pulse_diverged();
      wait_stage(STAGE_FREQ, 5000);
      repeat (2000) @(posedge clk);
      check(acq_status.stage == STAGE_FREQ && !ctrl.eq_dd, "held before DD");
      cfg.hold = '0;
      wait_stage(STAGE_TRACK, 5000);
    end

    // A DD watchdog expiry goes back to CMA and restarts the equalizer
    begin
      int eq_before, pulses_before;
      block_dd = 1'b1;
      pulse_diverged();
      wait_stage(STAGE_DD, 5000);
      eq_before = restarts_eq;
      pulses_before = watchdog_pulses;
      wait_stage(STAGE_CMA, WATCHDOG_LIMIT + 10);
      repeat (2) @(posedge clk);
      check(watchdog_pulses == pulses_before + 1, "watchdog expiry in DD");
      check(restarts_eq == eq_before + 1, "equalizer restarted on entering CMA from DD");
      block_dd = 1'b0;
      wait_stage(STAGE_TRACK, 5000);
    end

    // Timing and frequency expiries restart their own unit, and the stage is kept
    for (int frequency = 0; frequency < 2; frequency++) begin
      int tr_before, eq_before, foe_before, frame_before, pulses_before;
      stage_e stage;
      stage = frequency ? STAGE_FREQ : STAGE_TIMING;
      if (frequency) begin
        block_foe = 1'b1;
        pulse_diverged();
      end else begin
        block_tr = 1'b1;
        @(negedge clk) status.ingress.los = 1'b1;
        repeat (10) @(posedge clk);
        @(negedge clk) status.ingress.los = 1'b0;
      end
      wait_stage(stage, 200000);
      repeat (4) @(posedge clk);
      tr_before = restarts_tr;
      eq_before = restarts_eq;
      foe_before = restarts_foe;
      frame_before = restarts_frame;
      pulses_before = watchdog_pulses;
      repeat (2 * WATCHDOG_LIMIT + 10) @(posedge clk);
      check(watchdog_pulses == pulses_before + 2, $sformatf(
            "two expiries in stage %0d, %0d seen", stage, watchdog_pulses - pulses_before));
      check(acq_status.stage == stage, "stage kept through its expiries");
      if (frequency) begin
        check(restarts_foe == foe_before + 2, "foe restarted at each frequency expiry");
        check(
            restarts_tr == tr_before && restarts_eq == eq_before && restarts_frame == frame_before,
            "only foe restarted by the frequency watchdog");
      end else begin
        check(restarts_tr == tr_before + 2, "tr restarted at each timing expiry");
        check(
            restarts_eq == eq_before && restarts_foe == foe_before && restarts_frame == frame_before,
            "only tr restarted by the timing watchdog");
      end
      block_tr  = 1'b0;
      block_foe = 1'b0;
      wait_stage(STAGE_TRACK, 200000);
    end

    // LOS cleared with the scan skipped: timing waits for the restarted lock to drop
    begin
      cfg.skip_scan = 1'b1;
      @(negedge clk) status.ingress.los = 1'b1;
      repeat (100) @(posedge clk);
      @(negedge clk) status.ingress.los = 1'b0;
      wait_stage(STAGE_CMA, 1000);
      wait_stage(STAGE_TRACK, 5000);
      cfg.skip_scan = 1'b0;
    end

    // Skipping the scan hands the programmed dispersion back to cdc
    begin
      cfg.skip_scan = 1'b1;
      reset_dut();
      repeat (3) @(posedge clk);
      check(!ctrl.use_scan, "programmed dispersion in use when the scan is skipped");
      wait_stage(STAGE_TRACK, 20000);
    end

    // A held scan stage keeps expiring, with the scan run or skipped
    for (int skip = 0; skip < 2; skip++) begin
      int pulses_before, waited;
      cfg.skip_scan = 1'(skip);
      cfg.hold[STAGE_TIMING] = 1'b1;
      reset_dut();
      pulses_before = watchdog_pulses_scan;
      waited = 0;
      while (watchdog_pulses_scan < pulses_before + 2 && waited < 3 * WATCHDOG_LIMIT + 20000) begin
        @(posedge clk);
        waited++;
      end
      check(watchdog_pulses_scan >= pulses_before + 2, $sformatf(
            "held scan stage expired twice (skip_scan %0d)", skip));
      check(acq_status.stage == STAGE_SCAN, "held in the scan stage");
      cfg.hold = '0;
      wait_stage(STAGE_TRACK, 200000);
    end

    // A range committed during the scan starts it over inside the new range
    if (ENABLE_CDC) begin
      for (int below = 0; below < 2; below++) begin
        int range_min, range_max, candidate, result, outside;
        range_min = below ? -20000 : 10000;
        range_max = below ? -10000 : 20000;
        cfg.skip_scan = 1'b0;
        cfg.scan_min = -disp_t'(20000);
        cfg.scan_max = disp_t'(20000);
        cfg.coarse_step = 16'd2000;
        cfg.fine_step = 16'd200;
        reset_dut();
        if (below) begin
          candidate = 0;
          while (!(ctrl.use_scan && candidate > 0)) begin
            @(posedge clk);
            candidate = int'(ctrl.scan_disp);
          end
        end else begin
          // the first candidate follows the carrier measurement
          while (int'(ctrl.scan_disp) != -20000) @(posedge clk);
          repeat (30) @(posedge clk);
        end
        @(negedge clk);
        cfg.scan_min = disp_t'(range_min);
        cfg.scan_max = disp_t'(range_max);
        cfg.coarse_step = 16'd1000;
        cfg.fine_step = 16'd250;

        // the restart takes one clock and the new candidate another
        repeat (3) @(posedge clk);
        outside = 0;
        @(negedge clk);
        while (acq_status.stage == STAGE_SCAN) begin
          candidate = int'(ctrl.scan_disp);
          if (candidate < range_min || candidate > range_max) outside++;
          @(negedge clk);
        end
        check(outside == 0, $sformatf("no candidate outside the new range (%0d clocks)", outside));
        result = int'(acq_status.scan_result);
        if (below) begin
          check(result == range_max, $sformatf("scan result %0d at the top of the range", result));
        end else begin
          check(result - TRUE_DISP <= 250 && TRUE_DISP - result <= 250, $sformatf(
                "scan result %0d within the new fine step of %0d", result, TRUE_DISP));
        end
        wait_stage(STAGE_TRACK, 200000);
      end
    end

    // Ranges that reach past the end of cdc's range and that stay inside it
    if (ENABLE_CDC) begin
      for (int wide = 0; wide < 2; wide++) begin
        int result;
        cfg.skip_scan = 1'b0;
        cfg.scan_min = disp_t'(wide ? 8000 : 12000);
        cfg.scan_max = disp_t'(wide ? 23000 : 15000);
        cfg.coarse_step = 16'd1000;
        cfg.fine_step = 16'd250;
        reset_dut();
        wait_stage(STAGE_TRACK, 200000);
        result = int'(acq_status.scan_result);
        check(result - TRUE_DISP <= 250 && TRUE_DISP - result <= 250, $sformatf(
              "scan result %0d within the fine step of %0d", result, TRUE_DISP));
        check(ctrl.scan_mask == acq_status.scan_result, "result driven with its own mask");
      end
    end

    // A channel beyond either end of the range: the fine pass is clamped to the range
    if (ENABLE_CDC) begin
      for (int above = 0; above < 2; above++) begin
        int low, high, outside, result;
        low = above ? 14000 : 8000;
        high = above ? 20000 : 13000;
        cfg.skip_scan = 1'b0;
        cfg.scan_min = disp_t'(low);
        cfg.scan_max = disp_t'(high);
        cfg.coarse_step = 16'd1000;
        cfg.fine_step = 16'd250;
        reset_dut();

        // the first candidate is on scan_disp three clocks after the carrier measurement
        while (!status.cdc.carrier_done) @(posedge clk);
        repeat (4) @(posedge clk);
        outside = 0;
        @(negedge clk);
        while (acq_status.stage == STAGE_SCAN) begin
          if (ctrl.use_scan && (int'(ctrl.scan_disp) < low || int'(ctrl.scan_disp) > high))
            outside++;
          @(negedge clk);
        end
        result = int'(acq_status.scan_result);
        check(outside == 0, $sformatf(
              "no candidate outside %0d to %0d (%0d clocks)", low, high, outside));
        check(result == (above ? low : high), $sformatf(
              "scan result %0d at the end of %0d to %0d nearest %0d", result, low, high, TRUE_DISP
              ));
        wait_stage(STAGE_TRACK, 200000);
      end
    end

    // A candidate that cdc never takes, or one whose metric never comes, expires the
    // watchdog and the scan starts over from scan_min
    if (ENABLE_CDC) begin
      for (int measure = 0; measure < 2; measure++) begin
        int pulses_before, waited;
        cfg.scan_min = disp_t'(8000);
        cfg.scan_max = disp_t'(13000);
        reset_dut();
        // A swap already started completes, so the swap is blocked while the first
        // candidate is measured and the metric once the second is.
        while (!(int'(dut.scan_r) == SCAN_MEASURE_CODE &&
                 int'(ctrl.scan_disp) > (measure ? 8000 : 7999)))
        @(posedge clk);
        @(negedge clk);
        if (measure) block_metric = 1'b1;
        else block_swap = 1'b1;
        pulses_before = watchdog_pulses_scan;
        waited = 0;
        while (watchdog_pulses_scan == pulses_before && waited < WATCHDOG_LIMIT + 500) begin
          @(posedge clk);
          waited++;
        end
        check(watchdog_pulses_scan == pulses_before + 1, $sformatf(
              "watchdog expiry while waiting for a %s", measure ? "metric" : "swap"));
        block_metric = 1'b0;
        block_swap   = 1'b0;
        repeat (4) @(posedge clk);
        check(acq_status.stage == STAGE_SCAN && int'(ctrl.scan_disp) == 8000, $sformatf(
              "scan started over from scan_min, candidate %0d", int'(ctrl.scan_disp)));
        wait_stage(STAGE_TRACK, 200000);
      end
    end

    // A watchdog shorter than the carrier measurement expires in every wait, and each
    // expiry starts the measurement again, so the scan stage is never left
    if (ENABLE_CDC) begin
      for (int skip = 1; skip >= 0; skip--) begin
        int pulses_before, starts_before, done_seen;
        cfg.skip_scan = 1'(skip);
        cfg.watchdog  = 20'd30;
        reset_dut();
        pulses_before = watchdog_pulses_scan;
        done_seen = 0;
        repeat (400) begin
          @(posedge clk);
          if (status.cdc.carrier_done) done_seen++;
        end
        check(acq_status.stage == STAGE_SCAN && int'(dut.scan_r) == 0, $sformatf(
              "scan stage kept with a watchdog below the measurement, scan state %0d",
              int'(dut.scan_r)
              ));
        check(
            watchdog_pulses_scan - pulses_before inside {[12 : 13]}, $sformatf(
            "%0d expiries in 400 clocks with a watchdog of 30", watchdog_pulses_scan - pulses_before
            ));
        check(carrier_starts - (watchdog_pulses_scan - pulses_before) inside {[0 : 1]}, $sformatf(
              "%0d carrier measurements started for %0d expiries",
              carrier_starts,
              watchdog_pulses_scan - pulses_before
              ));
        check(done_seen == 0, "no measurement ended with a watchdog below its time");
        cfg.watchdog  = 20'(WATCHDOG_LIMIT);
        starts_before = carrier_starts;
        wait_stage(STAGE_TRACK, 200000);
        check(carrier_starts - starts_before inside {[0 : 1]},
              "one measurement once the watchdog exceeds it");
      end
    end

    // Divergence in the frame stage restarts CMA and what follows
    begin
      int tr_before, eq_before, foe_before, frame_before;
      block_frame = 1'b1;
      pulse_frame_lost();
      wait_stage(STAGE_FRAME, 10);
      repeat (4) @(posedge clk);
      tr_before = restarts_tr;
      eq_before = restarts_eq;
      foe_before = restarts_foe;
      frame_before = restarts_frame;
      pulse_diverged();
      repeat (3) @(posedge clk);
      check(acq_status.stage == STAGE_CMA && !ctrl.eq_dd,
            "CMA after divergence in the frame stage");
      check(
          restarts_eq == eq_before + 1 && restarts_foe == foe_before + 1 &&
            restarts_frame == frame_before + 1 && restarts_tr == tr_before,
          "equalizer, foe and frame restarted after divergence in the frame stage");
      block_frame = 1'b0;
      wait_stage(STAGE_TRACK, 5000);
    end

    // The count saturates, so a limit set after a long wait with the watchdog off expires
    // at once
    begin
      int pulses_before, eq_before;
      cfg.watchdog = '0;
      block_eq = 1'b1;
      pulse_diverged();
      wait_stage(STAGE_CMA, 10);
      repeat ((1 << 20) + 100) @(posedge clk);
      pulses_before = watchdog_pulses;
      eq_before = restarts_eq;
      @(negedge clk) cfg.watchdog = '1;
      repeat (3) @(posedge clk);
      check(watchdog_pulses == pulses_before + 1 && restarts_eq == eq_before + 1,
            "expiry at the largest limit after 2^20 clocks with the watchdog off");
      cfg.watchdog = 20'(WATCHDOG_LIMIT);
      block_eq = 1'b0;
      wait_stage(STAGE_TRACK, 200000);
    end

    check(masked_measures > 0 || !ENABLE_CDC, "candidates measured");
    check(mask_errors == 0, "every candidate measured with the mask of its scan");
    check(early_exits == 0, "every stage left only after its status was seen low");

    if (failures == 0) $display("TEST PASSED");
    else $fatal(1, "%0d checks failed", failures);
    $finish;
  end

endmodule
