// SEQUENCER AND MONITOR TESTS

  // SETTINGS
  // The coarse step is the null distance of the metric at roll-off 0.1. At a window
  // of 2^12 words the metric's spread is about a quarter of its drop over one fine step.
  localparam int ACQ_COARSE_STEP = 2000;
  localparam int ACQ_FINE_STEP = 500;
  localparam int ACQ_METRIC_WINDOW = 12;

  // A scan of the whole range at these settings takes about 60 superframes at 16 lanes,
  // so the scan tests cover 11,000 to 23,000 ps/nm of the channel's sign. The channel
  // then lies inside the range, away from its ends and half a coarse step from the
  // nearest coarse candidates.
  localparam int ACQ_SCAN_LOW = 11000;
  localparam int ACQ_SCAN_HIGH = 23000;
  // The watchdog runs through the carrier measurement at every entry into the scan
  // stage, so a short watchdog must be longer than that measurement.
  localparam int ACQ_CARRIER_CLOCKS = 4096 + 26;
  localparam int ACQ_SHORT_WATCHDOG = 5000;
  localparam int ACQ_RETUNE_CLOCKS = 1024 / 8 + 32 + 640 / (2 * LANES);  // fill, then a block
  localparam int ACQ_HOLD_WATCHDOG = 6000;
  localparam int ACQ_LOS_WATCHDOG = 2000;
  localparam int ACQ_COMMIT_CD = 10000;

  // The sweep scans 3,000 ps/nm either side of its channel, within the range of cdc,
  // so the channel lies half a coarse step from the nearest coarse candidates.
  localparam int ACQ_SWEEP_HALF = 3000;
  localparam int ACQ_SWEEP_LIMIT = 20000;

  // two coarse and three fine candidates around a channel at 0
  localparam int ACQ_SMALL_SCAN_MIN = -1000;
  localparam int ACQ_SMALL_SCAN_WINDOW = 9;

  // dark stretches of the LOS test with the scan skipped, in symbols
  localparam int ACQ_SHORT_DARK = 3000;
  localparam int ACQ_LONG_DARK = 60000;

  // monitor figures
  localparam int MON_EVM_SHIFT = $clog2(2 * LANES) + 4;
  localparam int MON_TAPS = 15;  // EQ_TAPS of the top as the testbench builds it
  localparam int MON_SWEEP = 4 * MON_TAPS;
  localparam int MON_HISTORY = 128;
  localparam int MON_LATENCY = 32;  // clocks searched between a model value and the register
  localparam int MON_RETUNE = 300;  // ps/nm of residual dispersion programmed in mid-run
  localparam int MON_DGD = 16;  // ps
  localparam int MON_AMP_DELAY = 5;  // clocks from a beat to the errors that see its update
  localparam real MON_TANGENTIAL = 0.607;  // tangential error left by the phase window
  localparam real MON_WALK = 0.424;  // phase-walk variance of the window per unit
  localparam real MON_EVM_LOW = 1.0;  // dB the EVM SNR may read below the table
  localparam real MON_EVM_HIGH = 0.3;  // dB it may read above
  localparam real MON_CD_LOW = 0.3;  // relative, below the growth of cd_num / cd_den
  localparam real MON_CD_HIGH = 0.3;  // relative, above it, with no skew
  localparam real MON_CD_HIGH_SKEW = 0.5;  // with a skew of 1 or 2 symbols
  localparam real MON_DGD_TOLERANCE = 0.15;  // symbols
  localparam int MON_DGD_REPORTS = 256;  // reports in the mean that the tolerance bounds
  localparam int MON_WINDOW_DELAY = 6;  // clocks from a beat to the accum_shift that judges it

  // EVENT LOG
  int acq_stage_seen[$];  // stages in order of entry
  longint acq_stage_at[$];
  longint acq_watchdog_at[$];
  int acq_watchdog_stage[$];
  longint acq_tr_restart_at[$];
  longint acq_eq_restart_at[$];
  longint acq_foe_restart_at[$];
  longint acq_frame_restart_at[$];
  longint acq_diverged_at[$];
  longint acq_foe_event_at[$];  // lock_lost or bound_restart of foe
  longint acq_frame_lost_at[$];
  longint acq_frame_found_at[$];
  longint acq_los_on_at[$];
  longint acq_los_off_at[$];
  logic [3:0] acq_restart_last;
  logic acq_los_last;
  int acq_stage_before;  // stage in the previous clock
  longint acq_disp_changed_at[$];
  int acq_disp_changed_to[$];
  int acq_disp_last;
  longint acq_restart_pulse_at[$];  // status.acq.restart
  longint acq_tr_lock_edge_at[$];
  bit acq_tr_lock_edge_to[$];
  logic acq_tr_lock_last;
  longint acq_los_hold_bad;  // clocks of LOS without the loops held
  longint acq_carrier_done_at[$];

  // The restart requests are read from the sequencer's control record at the top.
  always @(posedge clk) begin
    if (!bus.rst_n) begin
      acq_restart_last <= '0;
      acq_los_last <= 1'b1;
      acq_tr_lock_last <= 1'b0;
    end else begin
      if (acq_stage_seen.size() == 0 || acq_stage_seen[$] != int'(dut.status.acq.stage)) begin
        acq_stage_seen.push_back(int'(dut.status.acq.stage));
        acq_stage_at.push_back(cycle);
        $display("acq: stage %0d from clock %0d", dut.status.acq.stage, cycle);
      end
      // The pulse may come with the stage change it causes, so the stage of the
      // clock before is kept.
      if (dut.status.acq.watchdog) begin
        acq_watchdog_at.push_back(cycle);
        acq_watchdog_stage.push_back(acq_stage_before);
      end
      acq_stage_before <= int'(dut.status.acq.stage);
      if (dut.acq_ctrl.tr_restart && !acq_restart_last[0]) acq_tr_restart_at.push_back(cycle);
      if (dut.acq_ctrl.eq_restart && !acq_restart_last[1]) acq_eq_restart_at.push_back(cycle);
      if (dut.acq_ctrl.foe_restart && !acq_restart_last[2]) acq_foe_restart_at.push_back(cycle);
      if (dut.acq_ctrl.frame_restart && !acq_restart_last[3])
        acq_frame_restart_at.push_back(cycle);
      acq_restart_last <= {
        dut.acq_ctrl.frame_restart,
        dut.acq_ctrl.foe_restart,
        dut.acq_ctrl.eq_restart,
        dut.acq_ctrl.tr_restart
      };
      if (dut.status.eq.diverged) acq_diverged_at.push_back(cycle);
      if (dut.status.foe.lock_lost || dut.status.foe.bound_restart)
        acq_foe_event_at.push_back(cycle);
      if (dut.status.frame.lock_lost) acq_frame_lost_at.push_back(cycle);
      if (dut.status.frame.lock_found) acq_frame_found_at.push_back(cycle);
      if (dut.status.ingress.los && !acq_los_last) acq_los_on_at.push_back(cycle);
      if (!dut.status.ingress.los && acq_los_last) acq_los_off_at.push_back(cycle);
      acq_los_last <= dut.status.ingress.los;
      if (int'(dut.status.cdc.active_disp) != acq_disp_last) begin
        acq_disp_changed_at.push_back(cycle);
        acq_disp_changed_to.push_back(int'(dut.status.cdc.active_disp));
        acq_disp_last = int'(dut.status.cdc.active_disp);
        $display("acq: cdc uses %0d ps/nm from clock %0d", acq_disp_last, cycle);
      end
      if (dut.status.acq.restart) acq_restart_pulse_at.push_back(cycle);
      if (dut.status.cdc.carrier_done) acq_carrier_done_at.push_back(cycle);
      if (dut.status.tr.lock !== acq_tr_lock_last) begin
        acq_tr_lock_edge_at.push_back(cycle);
        acq_tr_lock_edge_to.push_back(dut.status.tr.lock);
      end
      acq_tr_lock_last <= dut.status.tr.lock;

      // Three clocks are allowed for the frame restart that comes first.
      if (acq_los_on_at.size() != 0 && dut.status.ingress.los && acq_los_last &&
          cycle > acq_los_on_at[$] + 3 &&
          !(dut.acq_ctrl.tr_hold && dut.acq_ctrl.eq_freeze && !dut.acq_ctrl.eq_dd))
        acq_los_hold_bad++;
    end
  end

  function automatic int acq_count(longint at[$], longint from, longint stop_at);
    int n = 0;
    foreach (at[i]) if (at[i] >= from && at[i] < stop_at) n++;
    return n;
  endfunction

  // lowest stage entered in [from, stop_at)
  function automatic int acq_lowest_stage(longint from, longint stop_at);
    int lowest = 7;
    foreach (acq_stage_at[i])
    if (acq_stage_at[i] >= from && acq_stage_at[i] < stop_at && acq_stage_seen[i] < lowest)
      lowest = acq_stage_seen[i];
    return lowest;
  endfunction

  function automatic bit acq_entered(int stage, longint from, longint stop_at);
    foreach (acq_stage_at[i])
    if (acq_stage_at[i] >= from && acq_stage_at[i] < stop_at && acq_stage_seen[i] == stage)
      return 1;
    return 0;
  endfunction

  // tr.lock as the log saw it in clock at
  function automatic bit acq_tr_lock_at(longint at);
    bit lock = 0;
    foreach (acq_tr_lock_edge_at[i]) if (acq_tr_lock_edge_at[i] <= at) lock = acq_tr_lock_edge_to[i];
    return lock;
  endfunction

  // first clock in [from, stop_at) with tr.lock low, or -1
  function automatic longint acq_tr_low_from(longint from, longint stop_at);
    if (!acq_tr_lock_at(from)) return from;
    foreach (acq_tr_lock_edge_at[i])
    if (acq_tr_lock_edge_at[i] > from && acq_tr_lock_edge_at[i] < stop_at && !acq_tr_lock_edge_to[i])
      return acq_tr_lock_edge_at[i];
    return -1;
  endfunction

  // first entry into stage in [from, stop_at), or -1
  function automatic longint acq_entry(int stage, longint from, longint stop_at);
    foreach (acq_stage_at[i])
    if (acq_stage_at[i] >= from && acq_stage_at[i] < stop_at && acq_stage_seen[i] == stage)
      return acq_stage_at[i];
    return -1;
  endfunction

  // stage changes in [from, stop_at)
  function automatic int acq_changes(longint from, longint stop_at);
    return acq_count(acq_stage_at, from, stop_at);
  endfunction

  // STREAM TAIL RECORDER
  // For every complete superframe, the first payload position from which every
  // symbol of both polarizations is erased.
  int acq_sf_count;
  int acq_sf_last_live;
  int acq_tail_start[$];

  always @(posedge clk) begin
    if (bus.rst_n && bus.tvalid && bus.tready) begin
      if (bus.tuser[0]) begin
        acq_sf_count = 0;
        acq_sf_last_live = -1;
      end
      for (int k = 0; k < LANES; k++) begin
        if (bus.tkeep[2*k]) begin
          if (!bus.tdata[k*SLOT_W+SLOT_ERASE_BIT] || !bus.tdata[(LANES+k)*SLOT_W+SLOT_ERASE_BIT])
            acq_sf_last_live = acq_sf_count;
          acq_sf_count++;
        end
      end
      if (bus.tlast && acq_sf_count == PAYLOAD_PER_SF) acq_tail_start.push_back(acq_sf_last_live + 1);
    end
  end

  // CAPTURE MODEL
  // The testbench's own copy of the tap point, one word per symbol as the monitor
  // section lays it out, with the clock of each beat.
  bit cap_model_on;
  int cap_model_tap;
  int cap_model_limit;  // beats to keep
  logic [19:0] cap_model_x[$];
  logic [19:0] cap_model_y[$];
  longint cap_model_at[$];

  always @(posedge clk) begin
    if (cap_model_on && bus.rst_n && cap_model_at.size() < cap_model_limit) begin
      if (cap_model_tap == 0 && dut.eq_valid) begin
        cap_model_at.push_back(cycle);
        for (int i = 0; i < LANES; i++) begin
          cap_model_x.push_back({dut.eq_x[i].re[EQ_W-1-:10], dut.eq_x[i].im[EQ_W-1-:10]});
          cap_model_y.push_back({dut.eq_y[i].re[EQ_W-1-:10], dut.eq_y[i].im[EQ_W-1-:10]});
        end
      end
      if (cap_model_tap == 1 && dut.cpe_valid) begin
        cap_model_at.push_back(cycle);
        for (int i = 0; i < LANES; i++) begin
          cap_model_x.push_back({dut.cpe_x[i].psi, 2'b00, dut.cpe_x[i].phi});
          cap_model_y.push_back({dut.cpe_y[i].psi, 2'b00, dut.cpe_y[i].phi});
        end
      end
    end
  end

  task automatic cap_model_start(int tap);
    cap_model_x.delete();
    cap_model_y.delete();
    cap_model_at.delete();
    cap_model_tap = tap;
    cap_model_limit = 1 << 30;
    cap_model_on = 1;
  endtask

  // SCENARIOS
  function automatic void set_acq_scenario();
    // At ±20,000 ps/nm the oscillator's phase noise leaves an error floor after the
    // dispersion compensation, so the scan tests, which expect traffic free of erasure,
    // put the whole linewidth on the transmit laser as the targets do.
    if (test_name inside {"acq_scan_pos", "acq_scan_neg", "acq_scan_sweep"}) sc.lo_share_percent = 0;
    case (test_name)
      "acq_scan_pos": begin
        sc.cd_ps_nm = 20000;
        sc.superframes = 42;
      end
      "acq_scan_neg": begin
        sc.cd_ps_nm = -20000;
        sc.superframes = 42;
      end
      "acq_scan_sweep": begin
        if (!$value$plusargs("scan_cd=%d", sc.cd_ps_nm)) $fatal(1, "acq_scan_sweep needs +scan_cd");
        sc.superframes = 36;
      end
      "acq_los": begin
        sc.los_symbol.push_back(4 * SF_LEN + 30000);
        sc.los_length.push_back(6000);
        sc.superframes = 12;
      end
      "acq_diverge": sc.superframes = 11;
      "acq_alias": begin
        sc.if_mhz = -400;
        sc.tx_step_symbol.push_back(4 * SF_LEN + 30000);
        sc.tx_step_mhz.push_back(3900);
        sc.superframes = 11;
      end
      "acq_frame_loss": sc.superframes = 13;
      "acq_cma_watchdog": sc.superframes = 12;
      "mon_capture": sc.superframes = 24;
      "acq_timing_watchdog", "acq_freq_watchdog", "acq_dd_watchdog": sc.superframes = 14;
      "acq_frame_escalation": sc.superframes = 15;
      "acq_cma_escalation": sc.superframes = 18;
      "acq_scan_hold": sc.superframes = 20;
      "acq_los_skip": begin
        sc.los_symbol.push_back(4 * SF_LEN + 30000);
        sc.los_length.push_back(ACQ_SHORT_DARK);
        sc.los_symbol.push_back(9 * SF_LEN + 20000);
        sc.los_length.push_back(ACQ_LONG_DARK);
        sc.superframes = 17;
      end
      "acq_commit": begin
        sc.cd_ps_nm = ACQ_COMMIT_CD;
        sc.superframes = 25;
      end
      "mon_figures": begin
        // three channel points inside the range of the monitor section's accuracy table
        int point;
        if (!$value$plusargs("mon_point=%d", point)) point = 0;
        case (point)
          1: begin
            sc.snr_centi_db = 1100;
            sc.cd_ps_nm = 20000;
            sc.if_mhz = -1500;
            sc.dgd_ps = MON_DGD;
          end
          2: begin
            sc.snr_centi_db = 1600;
            sc.cd_ps_nm = -10000;
            sc.if_mhz = 2500;
            sc.dgd_ps = 40;
          end
          default: sc.dgd_ps = 0;
        endcase
        sc.slip_symbol.push_back(7 * SF_LEN + 64 * 200 + 63);
        sc.slip_quadrants.push_back(1);
        sc.slip_symbol.push_back(8 * SF_LEN + 64 * 500 + 63);
        sc.slip_quadrants.push_back(-1);
        sc.superframes = 13;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    void'($value$plusargs("lo_share=%d", sc.lo_share_percent));
  endfunction

  function automatic bit acq_owns(string name);
    return name inside {"acq_scan_pos", "acq_scan_neg", "acq_scan_sweep", "acq_los", "acq_diverge", "acq_alias",
                        "acq_frame_loss", "acq_cma_watchdog", "mon_capture",
                        "acq_timing_watchdog", "acq_freq_watchdog", "acq_dd_watchdog",
                        "acq_frame_escalation", "acq_cma_escalation", "acq_scan_hold",
                        "acq_los_skip", "acq_commit", "mon_figures"};
  endfunction

  function automatic bit [31:0] acq_ctrl_value(bit skip, int held_stage);
    bit [31:0] value;
    value = 32'(skip) << apb.addr("PDSP_ACQ_CTRL_SKIP_SCAN_SHIFT");
    if (held_stage >= 0) value |= 32'(1 << held_stage) << apb.addr("PDSP_ACQ_CTRL_HOLD_SHIFT");
    return value;
  endfunction

  task automatic acq_write_scan(int low, int high, int coarse, int fine, int window);
    bit [31:0] value;
    apb.write("PDSP_ACQ_SCAN_RANGE", 32'(unsigned'(16'(low))) | (32'(unsigned'(16'(high))) << 16));
    apb.write("PDSP_ACQ_SCAN_STEP", 32'(coarse) | (32'(fine) << 16));
    apb.read("PDSP_TR_LOOP", value);
    value &= ~apb.addr("PDSP_TR_LOOP_METRIC_WINDOW_MASK");
    value |= 32'(window) << apb.addr("PDSP_TR_LOOP_METRIC_WINDOW_SHIFT");
    apb.write("PDSP_TR_LOOP", value);
  endtask

  function automatic int acq_sweep_end(int side);
    int value;
    value = sc.cd_ps_nm + side * ACQ_SWEEP_HALF;
    if (value > ACQ_SWEEP_LIMIT) value = ACQ_SWEEP_LIMIT;
    if (value < -ACQ_SWEEP_LIMIT) value = -ACQ_SWEEP_LIMIT;
    return value;
  endfunction

  // Registers written before the first commit. The scan runs from reset with the reset
  // range, so a test with scan settings of its own commits them while the datapath reset
  // holds the sequencer, and its scan starts from them as the reset ends.
  task automatic acq_configure();
    bit [31:0] value;
    bit held;
    held = test_name inside {"acq_scan_pos", "acq_scan_neg", "acq_scan_sweep", "acq_commit", "acq_cma_escalation",
                             "acq_scan_hold"};
    if (held) apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_DP_RESET_MASK"));
    case (test_name)
      "acq_scan_pos", "acq_scan_neg": begin
        apb.write("PDSP_ACQ_CTRL", 32'h0);
        apb.write("PDSP_CDC", cdc_word(0));
        if (sc.cd_ps_nm > 0)
          acq_write_scan(ACQ_SCAN_LOW, ACQ_SCAN_HIGH, ACQ_COARSE_STEP, ACQ_FINE_STEP,
                         ACQ_METRIC_WINDOW);
        else
          acq_write_scan(-ACQ_SCAN_HIGH, -ACQ_SCAN_LOW, ACQ_COARSE_STEP, ACQ_FINE_STEP,
                         ACQ_METRIC_WINDOW);
      end
      "acq_scan_sweep": begin
        apb.write("PDSP_ACQ_CTRL", 32'h0);
        apb.write("PDSP_CDC", cdc_word(0));
        acq_write_scan(acq_sweep_end(-1), acq_sweep_end(1), ACQ_COARSE_STEP, ACQ_FINE_STEP,
                       ACQ_METRIC_WINDOW);
      end
      "acq_commit": begin
        apb.write("PDSP_ACQ_CTRL", 32'h0);
        apb.write("PDSP_CDC", cdc_word(0));
        acq_write_scan(ACQ_COMMIT_CD - ACQ_COARSE_STEP / 2, ACQ_COMMIT_CD + ACQ_COARSE_STEP / 2,
                       ACQ_COARSE_STEP, ACQ_FINE_STEP, ACQ_METRIC_WINDOW);
      end
      "acq_timing_watchdog": begin
        apb.write("PDSP_ACQ_CTRL", acq_ctrl_value(1, STAGE_CMA));
        apb.write("PDSP_ACQ_WATCHDOG", 32'(ACQ_HOLD_WATCHDOG));
      end
      "acq_freq_watchdog": begin
        apb.write("PDSP_ACQ_CTRL", acq_ctrl_value(1, STAGE_DD));
        apb.write("PDSP_ACQ_WATCHDOG", 32'(ACQ_HOLD_WATCHDOG));
      end
      "acq_dd_watchdog": begin
        apb.write("PDSP_ACQ_CTRL", acq_ctrl_value(1, STAGE_FRAME));
        apb.write("PDSP_ACQ_WATCHDOG", 32'(ACQ_HOLD_WATCHDOG));
      end
      "acq_frame_escalation": begin
        apb.write("PDSP_ACQ_CTRL", acq_ctrl_value(1, STAGE_TRACK));
        apb.write("PDSP_ACQ_WATCHDOG", 32'(ACQ_HOLD_WATCHDOG));
      end
      "acq_cma_escalation": begin
        apb.write("PDSP_ACQ_CTRL", acq_ctrl_value(0, STAGE_FREQ));
        apb.write("PDSP_ACQ_WATCHDOG", 32'(ACQ_SHORT_WATCHDOG));
        acq_write_scan(ACQ_SMALL_SCAN_MIN, 0, 1000, 500, ACQ_SMALL_SCAN_WINDOW);
      end
      "acq_scan_hold": begin
        apb.write("PDSP_ACQ_CTRL", acq_ctrl_value(0, STAGE_TIMING));
        apb.write("PDSP_ACQ_WATCHDOG", 32'(ACQ_SHORT_WATCHDOG));
        acq_write_scan(ACQ_SMALL_SCAN_MIN, 0, 1000, 500, ACQ_SMALL_SCAN_WINDOW);
      end
      "acq_los": begin
        value = apb.addr("PDSP_ING_CTRL_RESET") & ~apb.addr("PDSP_ING_CTRL_LOS_WINDOW_MASK");
        value |= 32'(6) << apb.addr("PDSP_ING_CTRL_LOS_WINDOW_SHIFT");
        apb.write("PDSP_ING_CTRL", value);
      end
      "acq_cma_watchdog": begin
        apb.write("PDSP_ACQ_CTRL", (32'(1) << apb.addr("PDSP_ACQ_CTRL_SKIP_SCAN_SHIFT")) |
                  (32'(1 << STAGE_FREQ) << apb.addr("PDSP_ACQ_CTRL_HOLD_SHIFT")));
        apb.write("PDSP_ACQ_WATCHDOG", 32'(ACQ_SHORT_WATCHDOG));
      end
      "mon_capture": begin
        apb.write("PDSP_MON_CTRL", apb.addr("PDSP_MON_CTRL_RESET") & ~apb.addr(
                  "PDSP_MON_CTRL_TAP_POINT_MASK") & ~apb.addr("PDSP_MON_CTRL_TRIGGER_MASK") |
                  (32'(1) << apb.addr("PDSP_MON_CTRL_TAP_POINT_SHIFT")) |
                  (32'(3) << apb.addr("PDSP_MON_CTRL_TRIGGER_SHIFT")));
      end
      // the build must skip the scan on its own
      "nocdc": apb.write("PDSP_ACQ_CTRL", 32'h0);
      default: ;
    endcase
    if (held) begin
      apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_COMMIT_MASK") | apb.addr("PDSP_CTRL_DP_RESET_MASK"));
      while (!dut.egress_rst_done) @(negedge clk);
    end
  endtask


  // HELPERS
  task automatic acq_commit();
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_COMMIT_MASK"));
  endtask

  task automatic acq_wait_stage(int stage, longint clocks);
    longint stop_at = cycle + clocks;
    while (int'(dut.status.acq.stage) != stage && cycle < stop_at) @(negedge clk);
    if (int'(dut.status.acq.stage) != stage)
      $error("sequencer not in stage %0d within %0d clocks, in %0d", stage, clocks, int'(
             dut.status.acq.stage));

    // The stage log samples at the rising edge after the change, half a clock after this
    // wait sees it.
    @(negedge clk);
  endtask

  task automatic acq_wait_scored(int count);
    while (sb.superframes < count && !adc.exhausted) @(negedge clk);
    if (sb.superframes < count) $error("samples ran out before %0d superframes were scored", count);
  endtask

  function automatic int acq_signed16(bit [31:0] value);
    return int'(signed'(value[15:0]));
  endfunction

  task automatic acq_snapshot(string counter, output int value);
    bit [31:0] data;
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_SNAPSHOT_MASK"));
    apb.read(counter, data);
    value = int'(data);
  endtask

  // Superframes delivered from here on must carry no rotated unflagged interval.
  function automatic void acq_check_silent(int silent_before, string label);
    if (sb.silent_runs != silent_before)
      sb.fail($sformatf("%s: %0d intervals left rotated and unflagged", label,
                        sb.silent_runs - silent_before));
  endfunction

  // SCAN
  task automatic acq_scan_test();
    int result;
    int active;
    bit [31:0] value;

    // scan, from reset
    acq_wait_stage(STAGE_TIMING, 400000);
    if (!acq_entered(STAGE_SCAN, 0, cycle)) sb.fail("the scan stage was never shown");
    result = int'(dut.status.acq.scan_result);
    $display("acq: scan ended at clock %0d", cycle);
    acq_check_scan_result("scan", ACQ_FINE_STEP);
    repeat (400) @(negedge clk);
    apb.read("PDSP_CDC_STATUS", value);
    active = acq_signed16(value);
    if (active != result) sb.fail($sformatf("cdc uses %0d ps/nm after the scan chose %0d", active,
                                            result));

    // acquisition and one superframe of traffic, then a commit of MON_CTRL
    acq_wait_stage(STAGE_TRACK, 200000);
    acq_score_from_next();
    acq_wait_scored(1);
    apb.read("PDSP_MON_CTRL", value);
    value = value & ~apb.addr("PDSP_MON_CTRL_ACCUM_SHIFT_MASK") |
        (32'(8) << apb.addr("PDSP_MON_CTRL_ACCUM_SHIFT_SHIFT"));
    acq_unrelated_commit(result, "PDSP_MON_CTRL", value);
  endtask

  // A scan of a short range around the channel, then acquisition and scored traffic.
  task automatic acq_scan_sweep_test();
    int result;
    int active;
    bit [31:0] value;
    acq_wait_stage(STAGE_TIMING, 400000);
    result = int'(dut.status.acq.scan_result);
    $display("acq: sweep scan of %0d to %0d ended at clock %0d", acq_sweep_end(-1),
             acq_sweep_end(1), cycle);
    acq_check_scan_result("sweep", ACQ_FINE_STEP);
    repeat (400) @(negedge clk);
    apb.read("PDSP_CDC_STATUS", value);
    active = acq_signed16(value);
    if (active != result) sb.fail($sformatf("cdc uses %0d ps/nm after the scan chose %0d", active,
                                            result));
    acq_wait_stage(STAGE_TRACK, 200000);
    acq_score_from_next();
  endtask

  // LOSS OF SIGNAL
  task automatic acq_los_test();
    int los_sf;
    int silent;
    int position;
    int bound;
    bit found;
    longint clear_at;
    los_sf = sc.los_symbol[0] / SF_LEN;

    // The dark stretch is noise until lock is lost, so it and the rest of its
    // superframe are left out of the error count.
    sb.skip_from.push_back(sc.los_symbol[0]);
    sb.skip_to.push_back((los_sf + 1) * SF_LEN);
    acq_wait_stage(STAGE_TRACK, 200000);
    silent = sb.silent_runs;
    while (acq_los_on_at.size() == 0 || acq_los_off_at[$] < acq_los_on_at[$]) begin
      @(negedge clk);
      if (adc.exhausted) break;
    end
    if (acq_los_on_at.size() == 0 || acq_los_off_at[$] < acq_los_on_at[$]) begin
      sb.fail("LOS was never asserted and cleared");
      return;
    end
    clear_at = acq_los_off_at[$];
    $display("acq: LOS from clock %0d to %0d", acq_los_on_at[$], clear_at);
    acq_wait_stage(STAGE_TRACK, 200000);
    if (!acq_entered(STAGE_SCAN, clear_at, cycle))
      sb.fail("acquisition did not restart from the scan after LOS");
    if (acq_count(acq_frame_lost_at, acq_los_on_at[$], cycle) == 0)
      sb.fail("frame lock not lost after LOS");
    if (acq_count(acq_tr_restart_at, acq_los_on_at[$], cycle) == 0 ||
        acq_count(acq_eq_restart_at, acq_los_on_at[$], cycle) == 0 ||
        acq_count(acq_foe_restart_at, acq_los_on_at[$], cycle) == 0 ||
        acq_count(acq_frame_restart_at, acq_los_on_at[$], cycle) == 0)
      sb.fail("not every unit was restarted when LOS cleared");
    acq_wait_scored(sb.superframes + 1);

    // The monitor scores a beat at the falling edge before its handshake, and the tail
    // recorder takes it at that handshake.
    repeat (2) @(negedge clk);

    // the superframe of the LOS, delivered whole with its rest erased
    found = 0;
    if (acq_tail_start.size() < sb.results.size())
      sb.fail("tail recorder saw fewer superframes than the scoreboard");
    for (int i = 0; i < sb.results.size() && i < acq_tail_start.size(); i++) begin
      if (sb.results[i].tx_index != los_sf) continue;
      found = 1;
      position = acq_tail_start[i];
      // LOS is asserted within two windows of 64 clocks of the dark stretch and frame is
      // restarted in the next clock, so the tail starts within three windows and the
      // pipeline of the start of the dark stretch
      bound = sc.los_symbol[0] % SF_LEN + 3 * 64 * LANES + 1024;
      $display("acq: superframe %0d of the LOS is erased from payload symbol %0d", los_sf,
               position);
      if (position >= PAYLOAD_PER_SF)
        sb.fail($sformatf("superframe %0d of the LOS ends with unerased symbols", los_sf));
      else if (sb.payload_s[position] > bound)
        sb.fail($sformatf(
                "superframe %0d erased only from symbol %0d, LOS began at %0d",
                los_sf,
                sb.payload_s[position],
                sc.los_symbol[0] % SF_LEN
                ));
    end
    if (!found) sb.fail($sformatf("superframe %0d of the LOS was not delivered", los_sf));
    acq_check_silent(silent, "LOS");
  endtask

  // DIVERGENCE
  task automatic acq_diverge_test();
    longint inject_at;
    longint diverged_at;
    int silent;
    int count;
    bit [31:0] irq;
    acq_wait_stage(STAGE_TRACK, 200000);
    acq_wait_scored(1);
    silent = sb.silent_runs;

    // a tap limit of 1 puts every block over it
    inject_at = cycle;
    apb.write("PDSP_EQ_LIMIT", apb.addr("PDSP_EQ_LIMIT_RESET") & ~apb.addr(
              "PDSP_EQ_LIMIT_TAP_LIMIT_MASK") | 32'(1));
    acq_commit();
    while (acq_diverged_at.size() == 0 && cycle < inject_at + 2000) @(negedge clk);
    apb.write("PDSP_EQ_LIMIT", apb.addr("PDSP_EQ_LIMIT_RESET"));
    acq_commit();
    if (acq_diverged_at.size() == 0) begin
      sb.fail("no divergence restart with a tap limit of 1");
      return;
    end
    diverged_at = acq_diverged_at[0];
    repeat (40) @(negedge clk);
    $display("acq: %0d divergence restarts from clock %0d", acq_diverged_at.size(), diverged_at);
    if (!acq_entered(STAGE_CMA, diverged_at - 2, cycle)) sb.fail("sequencer not back to CMA");
    if (acq_count(acq_foe_restart_at, diverged_at - 2, diverged_at + 8) == 0 ||
        acq_count(acq_frame_restart_at, diverged_at - 2, diverged_at + 8) == 0)
      sb.fail("divergence did not restart foe and frame");
    acq_wait_stage(STAGE_TRACK, 200000);
    if (acq_lowest_stage(diverged_at - 2, cycle) < STAGE_CMA)
      sb.fail($sformatf("divergence sent the sequencer back to stage %0d", acq_lowest_stage(
                        diverged_at - 2, cycle)));
    if (acq_count(acq_tr_restart_at, diverged_at - 2, cycle) != 0)
      sb.fail("divergence restarted timing recovery");
    acq_snapshot("PDSP_CNT_EQ_DIVERGED", count);
    apb.read("PDSP_IRQ_STATUS", irq);
    if (count != acq_diverged_at.size())
      sb.fail($sformatf("CNT_EQ_DIVERGED is %0d, %0d restarts seen", count, acq_diverged_at.size()));
    if ((irq & apb.addr("PDSP_IRQ_STATUS_EQ_DIVERGED_MASK")) == 0)
      sb.fail("IRQ_STATUS.EQ_DIVERGED not set");
    acq_wait_scored(sb.superframes + 1);
    acq_check_silent(silent, "divergence");
  endtask

  // FREQUENCY STEP BEYOND PI/4T
  task automatic acq_alias_test();
    int freq_before;
    int freq_after;
    int expected;
    int silent;
    longint step_at;
    acq_wait_stage(STAGE_TRACK, 200000);
    acq_wait_scored(1);
    silent = sb.silent_runs;
    freq_before = int'(dut.status.foe.freq);
    step_at = cycle;

    // the run goes on until the superframe after the step is delivered
    while (sb.last_tx <= sc.tx_step_symbol[0] / SF_LEN + 1 && !adc.exhausted) @(negedge clk);
    freq_after = int'(dut.status.foe.freq);
    // the sign convention is taken from the estimate before the step
    expected = (sc.if_mhz + sc.tx_step_mhz[0]) * 65536 / 30500;
    if ((freq_before < 0) != (sc.if_mhz < 0)) expected = -expected;
    $display("acq: estimate %0d before the step, %0d after it, %0d expected", freq_before,
             freq_after, expected);
    if (acq_count(acq_foe_restart_at, step_at, cycle) == 0 &&
        acq_count(acq_foe_event_at, step_at, cycle) == 0)
      sb.fail("foe was not restarted after the step");
    if (acq_count(acq_eq_restart_at, step_at, cycle) != 0 ||
        acq_count(acq_tr_restart_at, step_at, cycle) != 0)
      sb.fail("the step restarted more than foe");
    if (acq_lowest_stage(step_at, cycle) < STAGE_FRAME)
      sb.fail($sformatf("the step sent the sequencer back to stage %0d", acq_lowest_stage(
                        step_at, cycle)));
    if (int'(dut.status.acq.stage) != STAGE_TRACK) sb.fail("not tracking after the step");
    if (freq_after - expected > 300 || expected - freq_after > 300)
      sb.fail($sformatf("estimate %0d after the step, %0d expected", freq_after, expected));
    acq_check_silent(silent, "frequency step");
  endtask

  // FRAME LOSS AND FRAME WATCHDOG
  task automatic acq_frame_loss_test();
    longint inject_at;
    longint lost_at;
    longint first_expiry;
    bit [31:0] value;
    int silent;
    acq_wait_stage(STAGE_TRACK, 200000);
    acq_wait_scored(1);
    silent = sb.silent_runs;

    // A threshold above 128 finds no header, and one miss ends lock.
    inject_at = cycle;
    value = apb.addr("PDSP_FRAME_RESET") & ~apb.addr("PDSP_FRAME_HDR_THRESH_MASK") &
        ~apb.addr("PDSP_FRAME_MISS_LIMIT_MASK");
    value |= (32'(255) << apb.addr("PDSP_FRAME_HDR_THRESH_SHIFT")) |
        (32'(1) << apb.addr("PDSP_FRAME_MISS_LIMIT_SHIFT"));
    apb.write("PDSP_FRAME", value);
    acq_commit();
    acq_wait_stage(STAGE_FRAME, 3 * SF_LEN / LANES);
    lost_at = cycle;
    if (acq_count(acq_frame_lost_at, inject_at, cycle) == 0) sb.fail("frame lock not lost");

    // two expiries of a short watchdog in the frame stage
    apb.write("PDSP_ACQ_WATCHDOG", 32'(ACQ_SHORT_WATCHDOG));
    acq_commit();
    while (acq_count(acq_watchdog_at, lost_at, cycle) < 2 && cycle < lost_at + 4 *
           ACQ_SHORT_WATCHDOG)
    @(negedge clk);
    apb.write("PDSP_ACQ_WATCHDOG", apb.addr("PDSP_ACQ_WATCHDOG_RESET"));
    apb.write("PDSP_FRAME", apb.addr("PDSP_FRAME_RESET"));
    acq_commit();
    if (acq_count(acq_watchdog_at, lost_at, cycle) < 2) begin
      sb.fail("the frame watchdog did not expire twice");
      return;
    end
    first_expiry = -1;
    foreach (acq_watchdog_at[i]) begin
      if (acq_watchdog_at[i] < lost_at) continue;
      if (acq_watchdog_stage[i] != STAGE_FRAME)
        sb.fail($sformatf("watchdog expired in stage %0d", acq_watchdog_stage[i]));
      if (first_expiry < 0) first_expiry = acq_watchdog_at[i];
    end
    $display("acq: frame lock lost at clock %0d, watchdog expiries from %0d", lost_at,
             first_expiry);

    // loss and first expiry restart the frame search alone
    if (acq_count(acq_foe_restart_at, inject_at, first_expiry + 4) != 0 ||
        acq_count(acq_eq_restart_at, inject_at, cycle) != 0 ||
        acq_count(acq_tr_restart_at, inject_at, cycle) != 0)
      sb.fail("frame loss or the first frame watchdog restarted more than frame");
    if (acq_count(acq_frame_restart_at, first_expiry - 2, first_expiry + 4) == 0)
      sb.fail("the first frame watchdog expiry did not restart frame");

    // the second expiry also restarts foe
    if (acq_count(acq_foe_restart_at, first_expiry + 4, cycle) == 0)
      sb.fail("the second frame watchdog expiry did not restart foe");
    if (acq_lowest_stage(inject_at, cycle) < STAGE_FRAME)
      sb.fail($sformatf("frame loss sent the sequencer back to stage %0d", acq_lowest_stage(
                        inject_at, cycle)));
    acq_wait_stage(STAGE_TRACK, 4 * SF_LEN / LANES);
    acq_check_silent(silent, "frame loss");
  endtask

  // CMA WATCHDOG
  task automatic acq_cma_watchdog_test();
    longint second;
    int in_cma;
    in_cma = 0;
    while (in_cma < 2 && cycle < 20 * ACQ_SHORT_WATCHDOG) begin
      @(negedge clk);
      in_cma = 0;
      foreach (acq_watchdog_at[i]) begin
        if (acq_watchdog_stage[i] == STAGE_CMA) in_cma++;
        else in_cma = 0;
      end
    end
    if (in_cma < 2) begin
      sb.fail("the CMA watchdog did not expire twice in a row");
      return;
    end
    second = acq_watchdog_at[$];
    if (acq_count(acq_eq_restart_at, acq_watchdog_at[$-1] - 2, acq_watchdog_at[$-1] + 4) == 0)
      sb.fail("the first CMA watchdog expiry did not restart the equalizer");
    repeat (8) @(negedge clk);
    if (!acq_entered(STAGE_SCAN, second - 2, cycle))
      sb.fail("the second CMA watchdog expiry did not restart the scan");
    $display("acq: CMA watchdog expired at clocks %0d and %0d", acq_watchdog_at[$-1], second);

    acq_release(1);
  endtask

  // CAPTURE
  // Reads the capture over APB and finds it in the model within a few beats of the
  // trigger.
  task automatic cap_check(string label, longint trigger_at);
    bit [31:0] value;
    bit [31:0] data[];
    logic [19:0] word[2][4096];
    int first;
    int offset;
    int mismatches;
    longint stop_at;
    stop_at = cycle + 20000;
    do begin
      apb.read("PDSP_MON_CAP_STATUS", value);
    end while (value[0] == 0 && cycle < stop_at);
    if (value[0] == 0) begin
      sb.fail($sformatf("%s capture never done", label));
      return;
    end
    for (int pol = 0; pol < 2; pol++) begin
      apb.read_words(PADDR_W'(apb.addr("PDSP_MON_CAP_ADDR")), PADDR_W'(apb.addr(
                     "PDSP_MON_CAP_DATA")), pol * 4096, 4096, data);
      for (int i = 0; i < 4096; i++) begin
        if (data[i][31:20] != 0) sb.fail($sformatf("%s capture word 0x%08x", label, data[i]));
        word[pol][i] = data[i][19:0];
      end
    end

    first = 0;
    while (first < cap_model_at.size() && cap_model_at[first] < trigger_at) first++;
    offset = -1;
    for (int k = -2; k <= 8 && offset < 0; k++) begin
      mismatches = 0;
      if (first + k < 0 || (first + k) * LANES + 4096 > cap_model_x.size()) continue;
      for (int i = 0; i < 4096; i++) begin
        if (word[0][i] != cap_model_x[(first+k)*LANES+i]) mismatches++;
        if (word[1][i] != cap_model_y[(first+k)*LANES+i]) mismatches++;
      end
      if (mismatches == 0) offset = k;
    end
    if (offset < 0) begin
      mismatches = 0;
      for (int i = 0; i < 4096; i++) mismatches += int'(word[0][i] != cap_model_x[first*LANES+i]);
      sb.fail($sformatf(
              "%s capture matches no run of beats near the trigger (%0d of 4096 X words differ at the trigger beat, first 0x%05x against 0x%05x)",
              label,
              mismatches,
              word[0][0],
              cap_model_x[first*LANES]
              ));
    end else
      $display("mon: %s capture equals the tap point from beat %0d after the trigger", label,
               offset);
  endtask

  task automatic mon_capture_test();
    longint arm_at;
    bit [31:0] value;

    // event trigger: frame lock found, cpe output, armed before the first lock
    cap_model_start(1);
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_CAP_ARM_MASK"));
    while (acq_frame_found_at.size() == 0 && cycle < 200000) @(negedge clk);
    if (acq_frame_found_at.size() == 0) begin
      sb.fail("frame lock never found");
      return;
    end
    cap_model_limit = cap_model_at.size() + 4096 / LANES + 16;
    cap_check("lock-found", acq_frame_found_at[0]);
    cap_model_on = 0;

    // register trigger, equalizer output, in traffic
    acq_wait_stage(STAGE_TRACK, 200000);
    value = apb.addr("PDSP_MON_CTRL_RESET") & ~apb.addr("PDSP_MON_CTRL_TAP_POINT_MASK") & ~apb.addr(
        "PDSP_MON_CTRL_TRIGGER_MASK");
    apb.write("PDSP_MON_CTRL", value);
    acq_commit();
    repeat (20) @(negedge clk);
    cap_model_start(0);
    arm_at = cycle;
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_CAP_ARM_MASK"));
    repeat (4096 / LANES + 40) @(negedge clk);
    cap_model_on = 0;
    cap_check("register", arm_at);
  endtask

  // BUILD OPTIONS
  task automatic acq_build_checks();
    bit [31:0] value;
    int stage_seen[7];
    if (test_name == "nomon") begin
      apb.write("PDSP_MON_CTRL", 32'h0303);
      apb.write("PDSP_MON_CAP_ADDR", 32'h1abc);
      apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_CAP_ARM_MASK"));
      repeat (20) @(negedge clk);
      apb.read("PDSP_MON_CTRL", value);
      if (value != 0) sb.fail($sformatf("MON_CTRL reads 0x%08x without the monitor", value));
      for (int address = 'h400; address <= 'h428; address += 4) begin
        bit slverr;
        apb.access(0, PADDR_W'(address), 32'h0, 4'h0, value, slverr);
        if (value != 0 || slverr)
          sb.fail($sformatf("0x%03x reads 0x%08x, PSLVERR %0d without the monitor", address, value,
                            slverr));
      end
    end

    // full acquisition from reset, the scan skipped by register or by the build
    acq_wait_stage(STAGE_TRACK, 200000);
    foreach (acq_stage_seen[i]) stage_seen[acq_stage_seen[i]] = 1;
    for (int stage = 0; stage < 7; stage++)
      if (!stage_seen[stage]) sb.fail($sformatf("acquisition never entered stage %0d", stage));
    if (test_name == "nocdc") begin
      apb.read("PDSP_ACQ_SCAN_RESULT", value);
      if (value != 0) sb.fail($sformatf("ACQ_SCAN_RESULT reads 0x%08x without cdc", value));
    end
    $display("acq: tracking at clock %0d", cycle);
  endtask

  // HELD STAGES AND WATCHDOGS
  // The expiries from clock from on, with the stage each one came in.
  task automatic acq_wait_expiries(int count, longint from, longint clocks, output longint at[$]);
    longint stop_at = cycle + clocks;
    at.delete();
    while (acq_count(acq_watchdog_at, from, cycle) < count && cycle < stop_at) @(negedge clk);
    foreach (acq_watchdog_at[i]) if (acq_watchdog_at[i] >= from) at.push_back(acq_watchdog_at[i]);
    if (at.size() < count)
      sb.fail($sformatf("%0d watchdog expiries within %0d clocks, %0d expected", at.size(), clocks,
                        count));
  endtask

  function automatic int acq_expiry_stage(longint at);
    foreach (acq_watchdog_at[i]) if (acq_watchdog_at[i] == at) return acq_watchdog_stage[i];
    return -1;
  endfunction

  // An expiry of a stage whose action keeps the stage comes one watchdog period after
  // the one before. The count restarts with the expiry, so one clock more is allowed.
  function automatic void acq_check_period(longint at[$], int period, string label);
    for (int i = 1; i < at.size(); i++)
    if (at[i] - at[i-1] < period || at[i] - at[i-1] > period + 1)
      sb.fail($sformatf("%s: expiries at clocks %0d and %0d, %0d apart with a watchdog of %0d",
                        label, at[i-1], at[i], at[i] - at[i-1], period));
  endfunction

  // CNT_ACQ_WATCHDOG against the pulses since reset, and the interrupt bit
  task automatic acq_check_watchdog_count();
    int count;
    int seen;
    bit [31:0] irq;
    apb.read("PDSP_IRQ_STATUS", irq);
    acq_snapshot("PDSP_CNT_ACQ_WATCHDOG", count);
    seen = acq_count(acq_watchdog_at, 0, cycle);
    $display("acq: CNT_ACQ_WATCHDOG %0d, %0d expiries seen", count, seen);
    if (count != seen)
      sb.fail($sformatf("CNT_ACQ_WATCHDOG is %0d, %0d expiries seen", count, seen));
    if ((irq & apb.addr("PDSP_IRQ_STATUS_ACQ_WATCHDOG_MASK")) == 0)
      sb.fail("IRQ_STATUS.ACQ_WATCHDOG not set after an expiry");
  endtask

  // The hold is released and the watchdog restored, and the run goes on to tracking.
  task automatic acq_release(bit skip);
    apb.write("PDSP_ACQ_WATCHDOG", apb.addr("PDSP_ACQ_WATCHDOG_RESET"));
    apb.write("PDSP_ACQ_CTRL", acq_ctrl_value(skip, -1));
    acq_commit();
    $display("acq: hold released at clock %0d", cycle);
    acq_wait_stage(STAGE_TRACK, 200000);
    acq_score_from_next();
  endtask

  // Frame can lock on its own during the scan or while an earlier stage is held, and then
  // delivers what the frozen or restarted equalizer makes of the signal. The BER and
  // erasure figures therefore start with the first superframe that begins in tracking,
  // and the superframe in flight is scored but left out of them. Rotated runs are still
  // searched in every superframe.
  task automatic acq_score_from_next();
    int scored;
    scored = sb.superframes;
    while (sb.superframes == scored && sb.in_superframe && !adc.exhausted) @(negedge clk);
    $display("acq: figures restart at clock %0d after %0d superframes", cycle, sb.superframes);
    sb.errors = 0;
    sb.bits = 0;
    sb.erased = 0;
    sb.symbols = 0;
    sb.superframes = 0;
  endtask

  // A restart request rising in [at - 1, at + 2] of an expiry or event at clock at.
  function automatic bit acq_near(longint restarts[$], longint at);
    return acq_count(restarts, at - 1, at + 3) != 0;
  endfunction

  // Timing held by hold bit 2: every expiry restarts timing recovery and nothing else.
  // Frequency held by hold bit 4: every expiry restarts foe and nothing else.
  task automatic acq_restart_hold_test(int stage);
    longint at[$];
    longint from;
    longint held_end;
    string label;
    label = (stage == STAGE_TIMING) ? "timing watchdog" : "frequency watchdog";
    acq_wait_stage(stage, 100000);
    acq_wait_expiries(3, cycle, 4 * ACQ_HOLD_WATCHDOG, at);
    if (at.size() < 3) return;
    repeat (4) @(negedge clk);
    from = at[0] - 1;
    held_end = cycle;
    $display("acq: %s expired at clocks %0d, %0d and %0d", label, at[0], at[1], at[2]);
    foreach (at[i]) begin
      if (acq_expiry_stage(at[i]) != stage)
        sb.fail($sformatf("%s: expiry at clock %0d in stage %0d", label, at[i], acq_expiry_stage(
                          at[i])));
      if (stage == STAGE_TIMING && !acq_near(acq_tr_restart_at, at[i]))
        sb.fail($sformatf("%s: no tr_restart for the expiry at clock %0d", label, at[i]));
      if (stage == STAGE_FREQ && !acq_near(acq_foe_restart_at, at[i]))
        sb.fail($sformatf("%s: no foe_restart for the expiry at clock %0d", label, at[i]));
    end
    acq_check_period(at, ACQ_HOLD_WATCHDOG, label);
    if (acq_changes(from, held_end) != 0)
      sb.fail($sformatf("%s: the held stage was left %0d times", label, acq_changes(from, held_end)));
    if (acq_count(acq_eq_restart_at, from, held_end) != 0 ||
        acq_count(acq_frame_restart_at, from, held_end) != 0 ||
        (stage == STAGE_TIMING && acq_count(acq_foe_restart_at, from, held_end) != 0) ||
        (stage == STAGE_FREQ && acq_count(acq_tr_restart_at, from, held_end) != 0))
      sb.fail($sformatf("%s: an expiry restarted another unit", label));
    if (acq_count(acq_los_on_at, from, held_end) != 0)
      sb.fail($sformatf("%s: LOS during the test", label));
    acq_check_watchdog_count();
    acq_release(1);
  endtask

  // DD held by hold bit 5: every expiry goes back to CMA with eq_restart, and CMA and
  // frequency are passed again.
  task automatic acq_dd_watchdog_test();
    longint at[$];
    longint from;
    longint held_end;
    longint back;
    acq_wait_stage(STAGE_DD, 100000);
    from = cycle;
    acq_wait_expiries(2, from, 4 * ACQ_HOLD_WATCHDOG + 40000, at);
    if (at.size() < 2) return;
    acq_wait_stage(STAGE_DD, 40000);
    held_end = cycle;
    foreach (at[i]) begin
      if (acq_expiry_stage(at[i]) != STAGE_DD)
        sb.fail($sformatf("DD watchdog: expiry at clock %0d in stage %0d", at[i], acq_expiry_stage(
                          at[i])));
      back = acq_entry(STAGE_CMA, at[i], at[i] + 3);
      if (back < 0 || acq_count(acq_stage_at, at[i], back) != 0)
        sb.fail($sformatf("DD watchdog: expiry at clock %0d not followed by CMA", at[i]));
      if (!acq_near(acq_eq_restart_at, at[i]))
        sb.fail($sformatf("DD watchdog: no eq_restart for the expiry at clock %0d", at[i]));
    end
    $display("acq: DD watchdog expired at clocks %0d and %0d", at[0], at[1]);
    if (acq_lowest_stage(from, held_end) < STAGE_CMA)
      sb.fail($sformatf("DD watchdog: sequencer went back to stage %0d", acq_lowest_stage(from,
                                                                                        held_end)));
    if (acq_entered(STAGE_FRAME, from, held_end)) sb.fail("DD watchdog: frame entered while held");
    if (acq_count(acq_tr_restart_at, from, held_end) != 0 ||
        acq_count(acq_frame_restart_at, from, held_end) != 0)
      sb.fail("DD watchdog: an expiry restarted timing recovery or frame");
    if (acq_count(acq_los_on_at, from, held_end) != 0) sb.fail("DD watchdog: LOS during the test");
    acq_check_watchdog_count();
    acq_release(1);
  endtask

  // Frame held by hold bit 6: the first expiry of each pair restarts frame, the second
  // frame and foe, and the stage stays.
  task automatic acq_frame_escalation_test();
    longint at[$];
    longint from;
    longint held_end;
    acq_wait_stage(STAGE_FRAME, 100000);
    from = cycle;
    acq_wait_expiries(4, from, 5 * ACQ_HOLD_WATCHDOG, at);
    if (at.size() < 4) return;
    repeat (4) @(negedge clk);
    held_end = cycle;
    $display("acq: frame watchdog expired at clocks %0d, %0d, %0d and %0d", at[0], at[1], at[2],
             at[3]);
    foreach (at[i]) begin
      if (acq_expiry_stage(at[i]) != STAGE_FRAME)
        sb.fail($sformatf("frame watchdog: expiry at clock %0d in stage %0d", at[i],
                          acq_expiry_stage(at[i])));
      if (!acq_near(acq_frame_restart_at, at[i]))
        sb.fail($sformatf("frame watchdog: no frame_restart for the expiry at clock %0d", at[i]));
      if (i % 2 == 1 && !acq_near(acq_foe_restart_at, at[i]))
        sb.fail($sformatf("frame watchdog: second expiry at clock %0d did not restart foe", at[i]));
    end
    if (acq_count(acq_foe_restart_at, from, held_end) != 2)
      sb.fail($sformatf("frame watchdog: %0d foe restarts over four expiries, 2 expected",
                        acq_count(acq_foe_restart_at, from, held_end)));
    acq_check_period(at, ACQ_HOLD_WATCHDOG, "frame watchdog");
    if (acq_changes(from, held_end) != 0) sb.fail("frame watchdog: the held stage was left");
    if (acq_count(acq_eq_restart_at, from, held_end) != 0 ||
        acq_count(acq_tr_restart_at, from, held_end) != 0)
      sb.fail("frame watchdog: an expiry restarted the equalizer or timing recovery");
    if (acq_count(acq_los_on_at, from, held_end) != 0)
      sb.fail("frame watchdog: LOS during the test");
    acq_check_watchdog_count();
    acq_release(1);
  endtask

  // Checks a scan that ended at clock at: result and register against the channel.
  task automatic acq_check_scan_result(string label, int fine);
    bit [31:0] value;
    int result;
    result = int'(dut.status.acq.scan_result);
    apb.read("PDSP_ACQ_SCAN_RESULT", value);
    $display("acq: %s scan result %0d ps/nm, register %0d, channel %0d", label, result,
             int'(value), sc.cd_ps_nm);
    if (int'(value) != result)
      sb.fail($sformatf("%s: ACQ_SCAN_RESULT reads %0d, status shows %0d", label, int'(value),
                        result));
    if (result - sc.cd_ps_nm > fine || sc.cd_ps_nm - result > fine)
      sb.fail($sformatf("%s: scan result %0d more than the fine step %0d from the channel's %0d",
                        label, result, fine, sc.cd_ps_nm));
  endtask

  // CMA held by hold bit 3 with the scan enabled: the first expiry restarts the
  // equalizer, the second also returns to the scan, which runs again, and the next
  // expiry starts a new pair.
  task automatic acq_cma_escalation_test();
    longint at[$];
    longint rescan;
    longint rescan_end;
    longint from;
    acq_wait_stage(STAGE_TIMING, 100000);
    if (!acq_entered(STAGE_SCAN, 0, cycle)) sb.fail("CMA escalation: no scan from reset");
    if (acq_count(acq_disp_changed_at, 0, cycle) == 0)
      sb.fail("CMA escalation: the first scan never changed the dispersion in use");
    acq_check_scan_result("first", 500);
    acq_wait_stage(STAGE_CMA, 100000);
    from = cycle;
    acq_wait_expiries(2, from, 3 * ACQ_SHORT_WATCHDOG, at);
    if (at.size() < 2) return;
    foreach (at[i])
    if (acq_expiry_stage(at[i]) != STAGE_CMA) begin
      sb.fail($sformatf("CMA escalation: expiry at clock %0d in stage %0d", at[i],
                        acq_expiry_stage(at[i])));
      return;
    end
    repeat (4) @(negedge clk);
    if (!acq_near(acq_eq_restart_at, at[0]) || acq_changes(at[0], at[1]) != 0)
      sb.fail("CMA escalation: the first expiry did not restart the equalizer alone");
    rescan = acq_entry(STAGE_SCAN, at[1], at[1] + 3);
    if (rescan < 0) begin
      sb.fail("CMA escalation: the second expiry did not return to the scan");
      return;
    end
    if (acq_count(acq_restart_pulse_at, at[1], at[1] + 3) == 0)
      sb.fail("CMA escalation: no acq.restart pulse for the second expiry");

    // the new scan starts over from scan_min and ends on the channel again
    acq_wait_stage(STAGE_TIMING, 100000);
    rescan_end = cycle;
    $display("acq: CMA expired at clocks %0d and %0d, scan again from %0d to %0d", at[0], at[1],
             rescan, rescan_end);
    if (acq_count(acq_disp_changed_at, rescan, rescan_end) == 0)
      sb.fail("CMA escalation: the second scan never changed the dispersion in use");
    acq_check_scan_result("second", 500);

    // a new pair
    acq_wait_stage(STAGE_CMA, 100000);
    from = cycle;
    acq_wait_expiries(1, from, 2 * ACQ_SHORT_WATCHDOG, at);
    if (at.size() < 1) return;
    repeat (4) @(negedge clk);
    if (acq_expiry_stage(at[0]) != STAGE_CMA || !acq_near(acq_eq_restart_at, at[0]) ||
        acq_changes(at[0], cycle) != 0)
      sb.fail("CMA escalation: the expiry after the new scan did not restart the equalizer alone");
    acq_check_watchdog_count();
    acq_release(0);
  endtask

  // Scan held by hold bit 1: once the scan has ended, each expiry starts it over from
  // scan_min.
  task automatic acq_scan_hold_test();
    longint at[$];
    longint from;
    longint held_end;
    int restarted;
    acq_wait_expiries(3, 0, 8 * ACQ_SHORT_WATCHDOG + 60000, at);
    if (at.size() < 3) return;
    repeat (4) @(negedge clk);
    held_end = cycle;
    $display("acq: scan watchdog expired at clocks %0d, %0d and %0d", at[0], at[1], at[2]);
    foreach (at[i]) begin
      if (acq_expiry_stage(at[i]) != STAGE_SCAN)
        sb.fail($sformatf("scan hold: expiry at clock %0d in stage %0d", at[i], acq_expiry_stage(
                          at[i])));
    end
    if (acq_entered(STAGE_TIMING, 0, held_end)) sb.fail("scan hold: timing entered while held");

    // each expiry but the last is followed by a return to scan_min before the next
    for (int i = 0; i + 1 < at.size(); i++) begin
      restarted = 0;
      foreach (acq_disp_changed_at[k])
      if (acq_disp_changed_at[k] > at[i] && acq_disp_changed_at[k] < at[i+1] &&
          acq_disp_changed_to[k] == ACQ_SMALL_SCAN_MIN)
        restarted = 1;
      if (!restarted)
        sb.fail($sformatf("scan hold: no new scan between the expiries at clocks %0d and %0d",
                          at[i], at[i+1]));
    end
    if (acq_count(acq_eq_restart_at, at[0], held_end) != 0 ||
        acq_count(acq_foe_restart_at, at[0], held_end) != 0 ||
        acq_count(acq_frame_restart_at, at[0], held_end) != 0)
      sb.fail("scan hold: an expiry restarted a unit after the scan");
    acq_check_watchdog_count();
    acq_release(0);
    acq_check_scan_result("after the hold", 500);
  endtask

  // LOSS OF SIGNAL WITH THE SCAN SKIPPED
  function automatic longint acq_los_off_after(longint rise);
    foreach (acq_los_off_at[i]) if (acq_los_off_at[i] > rise) return acq_los_off_at[i];
    return -1;
  endfunction

  // Waits for LOS number index (from 0) to rise and fall.
  task automatic acq_wait_los(int index, output longint rise, output longint fall);
    rise = -1;
    fall = -1;
    while (!adc.exhausted) begin
      @(negedge clk);
      if (acq_los_on_at.size() > index) begin
        rise = acq_los_on_at[index];
        fall = acq_los_off_after(rise);
        if (fall >= 0) break;
      end
    end
    if (fall < 0) sb.fail($sformatf("LOS %0d was never asserted and cleared", index));
    else $display("acq: LOS %0d from clock %0d to %0d", index, rise, fall);
  endtask

  // What every LOS must do: frame restarted as LOS rises, every unit restarted and the
  // scan entered as it falls, and the skipped scan left once the carrier is measured, its
  // bank is in use and the settling time has passed.
  function automatic void acq_check_los_edges(string label, longint rise, longint fall);
    longint scan_at;
    longint timing_at;
    longint done_at;
    longint bound;
    if (!acq_near(acq_frame_restart_at, rise + 1))
      sb.fail($sformatf("%s: no frame_restart in the clock after LOS rose", label));
    if (acq_count(acq_restart_pulse_at, rise, rise + 3) == 0 ||
        acq_count(acq_restart_pulse_at, fall, fall + 3) == 0)
      sb.fail($sformatf("%s: acq.restart did not pulse as LOS rose and fell", label));
    if (!acq_near(acq_tr_restart_at, fall) || !acq_near(acq_eq_restart_at, fall) ||
        !acq_near(acq_foe_restart_at, fall) || !acq_near(acq_frame_restart_at, fall))
      sb.fail($sformatf("%s: not every unit was restarted as LOS cleared", label));
    scan_at = acq_entry(STAGE_SCAN, fall - 1, fall + 3);
    if (scan_at < 0) sb.fail($sformatf("%s: the scan stage not entered as LOS cleared", label));
    else begin
      timing_at = acq_entry(STAGE_TIMING, scan_at, cycle);
      done_at = -1;
      foreach (acq_carrier_done_at[i])
      if (done_at < 0 && acq_carrier_done_at[i] > scan_at + 1) done_at = acq_carrier_done_at[i];
      bound = ACQ_CARRIER_CLOCKS + ACQ_RETUNE_CLOCKS + apb.addr("PDSP_ACQ_SETTLE_RESET") + 4;
      if (timing_at < 0) sb.fail($sformatf("%s: the skipped scan was never left", label));
      else if (done_at < 0 || done_at >= timing_at)
        sb.fail($sformatf("%s: timing entered at clock %0d before the carrier measurement ended",
                          label, timing_at));
      else if (timing_at - scan_at > bound)
        sb.fail($sformatf("%s: the skipped scan lasted %0d clocks, more than %0d", label,
                          timing_at - scan_at, bound));
      else
        $display("acq: %s: skipped scan from clock %0d, carrier measured at %0d, timing from %0d",
                 label, scan_at, done_at, timing_at);
    end
    if (acq_count(acq_frame_lost_at, rise, cycle) == 0)
      sb.fail($sformatf("%s: frame lock not lost", label));
  endfunction

  task automatic acq_los_skip_test();
    longint rise;
    longint fall;
    longint restart_at;
    longint cma_at;
    longint low_at;
    int silent;
    foreach (sc.los_symbol[i]) begin
      sb.skip_from.push_back(sc.los_symbol[i]);
      sb.skip_to.push_back(((sc.los_symbol[i] + sc.los_length[i]) / SF_LEN + 1) * SF_LEN);
    end
    acq_wait_stage(STAGE_TRACK, 200000);
    silent = sb.silent_runs;

    // short LOS: timing waits for tr.lock to drop after its restart
    acq_wait_los(0, rise, fall);
    if (fall < 0) return;
    acq_wait_stage(STAGE_TRACK, 200000);
    acq_check_los_edges("short LOS", rise, fall);
    restart_at = -1;
    foreach (acq_tr_restart_at[i])
    if (restart_at < 0 && acq_tr_restart_at[i] >= fall - 1) restart_at = acq_tr_restart_at[i];
    cma_at = acq_entry(STAGE_CMA, fall, cycle);
    if (restart_at >= 0 && cma_at >= 0) begin
      low_at = acq_tr_low_from(restart_at + 1, cma_at);
      $display("acq: tr_restart at clock %0d with tr.lock %0d, tr.lock low from %0d, CMA from %0d",
               restart_at, acq_tr_lock_at(restart_at), low_at, cma_at);
      if (low_at < 0)
        sb.fail("short LOS: timing left without tr.lock seen low after its restart");
      if (!acq_tr_lock_at(restart_at))
        $display("note: tr.lock was already low at the restart, so the wait was not exercised");
    end
    if (acq_los_hold_bad != 0)
      sb.fail($sformatf("short LOS: %0d clocks of LOS without timing held, the equalizer frozen and DD off",
                        acq_los_hold_bad));

    // long LOS with a short watchdog: the count stays at zero while LOS is asserted
    if (acq_los_on_at.size() > 1) begin
      sb.fail("second LOS came before tracking was regained");
      return;
    end
    apb.write("PDSP_ACQ_WATCHDOG", 32'(ACQ_LOS_WATCHDOG));
    acq_commit();
    acq_wait_los(1, rise, fall);
    if (fall < 0) return;
    apb.write("PDSP_ACQ_WATCHDOG", apb.addr("PDSP_ACQ_WATCHDOG_RESET"));
    acq_commit();
    if (fall - rise <= ACQ_LOS_WATCHDOG)
      sb.fail($sformatf("long LOS lasted %0d clocks, not above the watchdog", fall - rise));
    if (acq_count(acq_watchdog_at, rise, fall + 1) != 0)
      sb.fail($sformatf("long LOS: %0d watchdog expiries while LOS was asserted", acq_count(
                        acq_watchdog_at, rise, fall + 1)));
    acq_wait_stage(STAGE_TRACK, 200000);
    acq_check_los_edges("long LOS", rise, fall);
    if (acq_los_hold_bad != 0)
      sb.fail($sformatf("long LOS: %0d clocks of LOS without timing held, the equalizer frozen and DD off",
                        acq_los_hold_bad));
    acq_wait_scored(sb.superframes + 1);
    acq_check_silent(silent, "LOS with the scan skipped");
  endtask

  // COMMIT AFTER A SCAN
  // A commit of an unrelated register copies the programmed dispersion of 0, and cdc must
  // keep the scan result with traffic unharmed.
  task automatic acq_unrelated_commit(int result, string name, bit [31:0] value);
    longint commit_at;
    int scored;
    int first;
    bit [31:0] data;
    apb.read("PDSP_CDC", data);
    if (data[15:0] != 0) sb.fail($sformatf("CDC reads 0x%08x before the commit", data));
    apb.write(name, value);
    commit_at = cycle;
    acq_commit();
    $display("acq: %s written 0x%08x and committed at clock %0d", name, value, commit_at);
    scored = sb.superframes;
    first = sb.results.size();
    acq_wait_scored(scored + 2);
    apb.read("PDSP_ACQ_SCAN_RESULT", data);
    if (acq_signed16(data) != result)
      sb.fail($sformatf("commit changed the scan result from %0d to %0d", result, acq_signed16(
                        data)));
    apb.read("PDSP_CDC_STATUS", data);
    if (acq_signed16(data) != result)
      sb.fail($sformatf("cdc uses %0d ps/nm after the commit, not the scan's %0d", acq_signed16(
                        data), result));
    if (acq_count(acq_disp_changed_at, commit_at, cycle) != 0)
      sb.fail("the dispersion in use changed after the commit");
    if (acq_count(acq_frame_lost_at, commit_at, cycle) != 0)
      sb.fail("frame lock lost after the commit");
    if (acq_lowest_stage(commit_at, cycle) < STAGE_TRACK)
      sb.fail($sformatf("sequencer left tracking after the commit (stage %0d)", acq_lowest_stage(
                        commit_at, cycle)));
    for (int i = first; i < sb.results.size(); i++) begin
      if (sb.results[i].erased != 0)
        sb.fail($sformatf("superframe %0d after the commit has %0d erased symbols",
                          sb.results[i].tx_index, sb.results[i].erased));
      if (real'(sb.results[i].errors) > ber_limit * real'(sb.results[i].bits))
        sb.fail($sformatf("superframe %0d after the commit has %0d errors in %0d bits",
                          sb.results[i].tx_index, sb.results[i].errors, sb.results[i].bits));
    end
  endtask

  task automatic acq_commit_test();
    bit [31:0] value;
    acq_wait_stage(STAGE_TIMING, 400000);
    acq_check_scan_result("commit test", ACQ_FINE_STEP);
    acq_wait_stage(STAGE_TRACK, 200000);
    acq_score_from_next();
    acq_wait_scored(1);

    // a longer bound count for foe, which leaves the estimator as it is in this channel
    apb.read("PDSP_FOE_GAIN", value);
    value = value & ~apb.addr("PDSP_FOE_GAIN_BOUND_UPDATES_MASK") |
        (32'(24) << apb.addr("PDSP_FOE_GAIN_BOUND_UPDATES_SHIFT"));
    acq_unrelated_commit(int'(dut.status.acq.scan_result), "PDSP_FOE_GAIN", value);
  endtask

  // DISPATCH
  task automatic acq_run();
    case (test_name)
      "acq_scan_pos", "acq_scan_neg": acq_scan_test();
      "acq_scan_sweep": acq_scan_sweep_test();
      "acq_los": acq_los_test();
      "acq_diverge": acq_diverge_test();
      "acq_alias": acq_alias_test();
      "acq_frame_loss": acq_frame_loss_test();
      "acq_cma_watchdog": acq_cma_watchdog_test();
      "mon_capture": mon_capture_test();
      "acq_timing_watchdog": acq_restart_hold_test(STAGE_TIMING);
      "acq_freq_watchdog": acq_restart_hold_test(STAGE_FREQ);
      "acq_dd_watchdog": acq_dd_watchdog_test();
      "acq_frame_escalation": acq_frame_escalation_test();
      "acq_cma_escalation": acq_cma_escalation_test();
      "acq_scan_hold": acq_scan_hold_test();
      "acq_los_skip": acq_los_skip_test();
      "acq_commit": acq_commit_test();
      "mon_figures": mon_figures_test();
      default: $fatal(1, "no sequencer test %s", test_name);
    endcase
  endtask

  // MONITOR FIGURES
  // The testbench's own EVM and tap-moment arithmetic, written from the monitor section
  // and fed from the cpe output and the equalizer's tap output at the top.

  int mon_cos[129];
  int mon_sin[129];
  int mon_amp;
  int mon_amp_step[$];  // amplitude updates not yet seen by the errors
  longint mon_amp_at[$];
  int mon_beats;
  longint mon_err_acc;
  longint mon_sig_acc;
  int mon_wide_terms;  // terms above 24 bits, saturated by the model
  longint mon_win_err[$];
  longint mon_win_sig[$];
  longint mon_win_at[$];
  longint mon_beat_err[$];  // beat sums not yet in the accumulators
  longint mon_beat_sig[$];
  longint mon_beat_at[$];
  int mon_evm_matched;
  int mon_evm_unmatched;
  logic [31:0] mon_err_last;
  logic [31:0] mon_sig_last;

  longint mon_tap_re[MON_HISTORY][MON_SWEEP];
  longint mon_tap_im[MON_HISTORY][MON_SWEEP];
  longint mon_sweep_cd[MON_HISTORY];
  longint mon_sweep_den[MON_HISTORY];
  longint mon_sweep_dgd[MON_HISTORY];
  longint mon_sweep_dgd_den[MON_HISTORY];
  bit mon_latency_ok[MON_LATENCY];
  int mon_field_hits[MON_LATENCY][4];  // reports whose cd_num, cd_den, dgd_num or dgd_den match
  int mon_tap_events;
  logic [31:0] mon_cd_last;
  logic [31:0] mon_den_last;
  logic [31:0] mon_dgd_last;
  logic [31:0] mon_dgd_den_last;

  // DGD figure over consecutive reports
  bit mon_dgd_collect;
  int mon_dgd_count;
  real mon_dgd_sum;

  localparam int MON_COUNT_HISTORY = 256;
  longint mon_slip_count[2];
  longint mon_erased_count;
  longint mon_erased_at;  // clock of the last erased symbol
  longint mon_erased_history[MON_COUNT_HISTORY];  // count after each clock

  initial begin
    for (int i = 0; i <= 128; i++) begin
      mon_cos[i] = int'($floor(255.0 * $cos(2.0 * 3.141592653589793 * i / 1024.0) + 0.5));
      mon_sin[i] = int'($floor(255.0 * $sin(2.0 * 3.141592653589793 * i / 1024.0) + 0.5));
    end
    foreach (mon_latency_ok[d]) mon_latency_ok[d] = 1;
  end

  function automatic longint mon_shift_sat(longint value);
    longint shifted;
    shifted = value >>> 16;
    if (shifted > 64'sh7fff_ffff) return 64'sh7fff_ffff;
    if (shifted < -64'sh8000_0000) return -64'sh8000_0000;
    return shifted;
  endfunction

  function automatic longint mon_shift_usat(longint value);
    longint shifted;
    shifted = value >>> 16;
    return shifted > 64'hffff_ffff ? 64'hffff_ffff : shifted;
  endfunction

  function automatic longint mon_term(longint value);
    if (value >= (longint'(1) << 24)) begin
      mon_wide_terms++;
      return (longint'(1) << 24) - 1;
    end
    return value;
  endfunction

  // EVM of one cpe beat
  function automatic void mon_evm_beat();
    cpe_sym_t symbol;
    longint sum_e;
    int x;
    int delta;
    int magnitude;
    longint in_phase;
    longint quadrature;
    longint e;
    longint beat_err;
    longint beat_sig;
    sum_e = 0;
    beat_err = 0;
    beat_sig = 0;
    while (mon_amp_at.size() != 0 && mon_amp_at[0] <= cycle - MON_AMP_DELAY) begin
      mon_amp += mon_amp_step.pop_front();
      void'(mon_amp_at.pop_front());
      if (mon_amp < 0) mon_amp = 0;
      if (mon_amp > 65535) mon_amp = 65535;
    end
    for (int pol = 0; pol < 2; pol++) begin
      for (int i = 0; i < LANES; i++) begin
        symbol = pol ? dut.cpe_y[i] : dut.cpe_x[i];
        x = (int'(symbol.psi) - int'(symbol.phi) - 128) & 255;
        delta = (x >= 128) ? x - 256 : x;
        magnitude = (delta < 0) ? -delta : delta;
        in_phase = (longint'(symbol.mag) * mon_cos[magnitude]) >>> 4;
        quadrature = (longint'(symbol.mag) * mon_sin[magnitude]) >>> 4;
        if (delta < 0) quadrature = -quadrature;
        e = in_phase - mon_amp;
        beat_err += mon_term((e * e + quadrature * quadrature) >>> 8);
        beat_sig += mon_term((in_phase * in_phase + quadrature * quadrature) >>> 8);
        sum_e += e;
      end
    end
    mon_amp_step.push_back(int'(sum_e >>> MON_EVM_SHIFT));
    mon_amp_at.push_back(cycle);
    mon_beat_err.push_back(beat_err);
    mon_beat_sig.push_back(beat_sig);
    mon_beat_at.push_back(cycle);
  endfunction

  // Window accounting of the beats that reached the monitor MON_WINDOW_DELAY clocks ago,
  // against the accum_shift of this clock
  function automatic void mon_evm_window();
    while (mon_beat_at.size() != 0 && mon_beat_at[0] <= cycle - MON_WINDOW_DELAY) begin
      mon_err_acc += mon_beat_err.pop_front();
      mon_sig_acc += mon_beat_sig.pop_front();
      void'(mon_beat_at.pop_front());
      mon_beats++;
      if (mon_beats >= 1 << int'(dut.cfg.mon.accum_shift)) begin
        mon_win_err.push_back(mon_shift_usat(mon_err_acc));
        mon_win_sig.push_back(mon_shift_usat(mon_sig_acc));
        mon_win_at.push_back(cycle);
        mon_err_acc = 0;
        mon_sig_acc = 0;
        mon_beats = 0;
      end
    end
  endfunction

  // Tap moments of the sweep whose last tap is read in this clock. Tap k of the sweep
  // is read k + 1 - MON_SWEEP clocks from now, so each clock's taps are kept.
  function automatic void mon_tap_sweep();
    int slot;
    int offset;
    longint re;
    longint im;
    longint energy;
    longint m2;
    longint s0_re[4];
    longint s0_im[4];
    longint s1_re[4];
    longint s1_im[4];
    longint delay;
    longint gain;
    slot = int'(cycle % MON_HISTORY);
    for (int f = 0; f < 4; f++) begin
      for (int n = 0; n < MON_TAPS; n++) begin
        mon_tap_re[slot][f*MON_TAPS+n] = longint'(dut.eq_taps[f][n].re);
        mon_tap_im[slot][f*MON_TAPS+n] = longint'(dut.eq_taps[f][n].im);
      end
    end

    energy = 0;
    m2 = 0;
    s0_re = '{4{0}};
    s0_im = '{4{0}};
    s1_re = '{4{0}};
    s1_im = '{4{0}};
    for (int k = 0; k < MON_SWEEP; k++) begin
      int f;
      re = mon_tap_re[int'((cycle - MON_SWEEP + 1 + k) % MON_HISTORY)][k];
      im = mon_tap_im[int'((cycle - MON_SWEEP + 1 + k) % MON_HISTORY)][k];
      f = k / MON_TAPS;
      offset = k % MON_TAPS - (MON_TAPS - 1) / 2;
      energy += re * re + im * im;
      m2 += offset * offset * (re * re + im * im);
      s0_re[f] += re;
      s0_im[f] += im;
      s1_re[f] += offset * re;
      s1_im[f] += offset * im;
    end

    // filters XX and XY feed output X, YX and YY output Y
    delay = 0;
    gain  = 0;
    for (int f = 0; f < 4; f++) begin
      if (f < 2) delay += s1_re[f] * s0_re[f] + s1_im[f] * s0_im[f];
      else delay -= s1_re[f] * s0_re[f] + s1_im[f] * s0_im[f];
      gain += s0_re[f] * s0_re[f] + s0_im[f] * s0_im[f];
    end
    mon_sweep_cd[slot] = mon_shift_sat(m2);
    mon_sweep_den[slot] = mon_shift_usat(energy);
    mon_sweep_dgd[slot] = mon_shift_sat(delay);
    mon_sweep_dgd_den[slot] = mon_shift_usat(gain);
  endfunction

  // A register change must equal a model value of the last few clocks, and the tap
  // moments must keep one latency throughout.
  function automatic void mon_compare();
    bit found;
    int slot;
    if (dut.mon_status.err_power !== mon_err_last || dut.mon_status.sig_power !== mon_sig_last) begin
      found = 0;
      foreach (mon_win_at[i])
      if (mon_win_at[i] + MON_LATENCY >= cycle && mon_win_err[i] == longint'(dut.mon_status.err_power)
          && mon_win_sig[i] == longint'(dut.mon_status.sig_power))
        found = 1;
      if (found) mon_evm_matched++;
      else begin
        mon_evm_unmatched++;
        if (mon_evm_unmatched <= 4)
          $display("mon: clock %0d err_power %0d sig_power %0d, model window %0d %0d", cycle,
                   dut.mon_status.err_power, dut.mon_status.sig_power,
                   mon_win_err.size() ? mon_win_err[$] : -1,
                   mon_win_sig.size() ? mon_win_sig[$] : -1);
      end
    end
    if (cycle > MON_HISTORY && (dut.mon_status.cd_num !== mon_cd_last ||
        dut.mon_status.cd_den !== mon_den_last || dut.mon_status.dgd_num !== mon_dgd_last ||
        dut.mon_status.dgd_den !== mon_dgd_den_last)) begin
      mon_tap_events++;
      for (int d = 0; d < MON_LATENCY; d++) begin
        slot = int'((cycle - d) % MON_HISTORY);
        mon_field_hits[d][0] += int'(mon_sweep_cd[slot] == longint'(dut.mon_status.cd_num));
        mon_field_hits[d][1] += int'(mon_sweep_den[slot] == longint'(dut.mon_status.cd_den));
        mon_field_hits[d][2] += int'(mon_sweep_dgd[slot] == longint'(signed'(dut.mon_status.dgd_num)));
        mon_field_hits[d][3] += int'(mon_sweep_dgd_den[slot] == longint'(dut.mon_status.dgd_den));
        if (mon_sweep_cd[slot] != longint'(dut.mon_status.cd_num) ||
            mon_sweep_den[slot] != longint'(dut.mon_status.cd_den) ||
            mon_sweep_dgd[slot] != longint'(signed'(dut.mon_status.dgd_num)) ||
            mon_sweep_dgd_den[slot] != longint'(dut.mon_status.dgd_den))
          mon_latency_ok[d] = 0;
      end
      if (mon_dgd_collect && mon_dgd_count < MON_DGD_REPORTS && dut.mon_status.dgd_den != 0) begin
        mon_dgd_sum += real'(signed'(dut.mon_status.dgd_num)) / real'(dut.mon_status.dgd_den);
        mon_dgd_count++;
      end
    end
    mon_err_last = dut.mon_status.err_power;
    mon_sig_last = dut.mon_status.sig_power;
    mon_cd_last  = dut.mon_status.cd_num;
    mon_den_last = dut.mon_status.cd_den;
    mon_dgd_last = dut.mon_status.dgd_num;
    mon_dgd_den_last = dut.mon_status.dgd_den;
  endfunction

  always @(posedge clk) begin
    if (ENABLE_MON && test_name == "mon_figures") begin
      if (!dut.unit_rst_n) begin
        mon_amp = 0;
        mon_amp_step.delete();
        mon_amp_at.delete();
        mon_beats = 0;
        mon_err_acc = 0;
        mon_sig_acc = 0;
        mon_beat_err.delete();
        mon_beat_sig.delete();
        mon_beat_at.delete();
        mon_slip_count = '{0, 0};
        mon_erased_count = 0;
        mon_err_last = dut.mon_status.err_power;
        mon_sig_last = dut.mon_status.sig_power;
      end else begin
        mon_evm_window();
        mon_compare();
        if (dut.cpe_valid) mon_evm_beat();
        mon_tap_sweep();
        for (int pol = 0; pol < 2; pol++) mon_slip_count[pol] += dut.status.frame.slip[pol];
        if (dut.frame_valid) begin
          for (int i = 0; i < LANES; i++) begin
            if (dut.frame_x[i].keep && dut.frame_x[i].erase) mon_erased_count++;
            if (dut.frame_y[i].keep && dut.frame_y[i].erase) mon_erased_count++;
            if ((dut.frame_x[i].keep && dut.frame_x[i].erase) ||
                (dut.frame_y[i].keep && dut.frame_y[i].erase))
              mon_erased_at = cycle;
          end
        end
        mon_erased_history[cycle%MON_COUNT_HISTORY] = mon_erased_count;
      end
    end
  end

  // RETUNE TRACE
  // With +trace, from the retune on: whole-position tap moves of the equalizer, its DD
  // mode, foe's estimate for the first MON_TRACE_FREQ clocks, frame's slip and erasure
  // decisions, and every run of erased symbols that leaves frame.
  localparam int MON_TRACE_FREQ = 2000;
  bit mon_trace_on;
  logic signed [15:0] mon_tap_last[4][MON_TAPS][2];
  int mon_run_length[2];
  longint mon_run_from[2];
  logic mon_dd_last;
  int mon_freq_last;
  longint mon_trace_from;

  function automatic bit mon_taps_moved(int shift);
    bit any;
    int source;
    any = 0;
    for (int f = 0; f < 4; f++) begin
      for (int n = 0; n < MON_TAPS; n++) begin
        source = n - shift;
        if (source < 0 || source >= MON_TAPS) begin
          if (dut.eq_taps[f][n].re != 0 || dut.eq_taps[f][n].im != 0) return 0;
        end else begin
          if (dut.eq_taps[f][n].re != mon_tap_last[f][source][0] ||
              dut.eq_taps[f][n].im != mon_tap_last[f][source][1])
            return 0;
          if (mon_tap_last[f][source][0] != 0 || mon_tap_last[f][source][1] != 0) any = 1;
        end
      end
    end
    return any;
  endfunction

  function automatic void mon_trace_erased(int pol, bit erased, bit kept);
    if (!kept) return;
    if (erased) begin
      if (mon_run_length[pol] == 0) mon_run_from[pol] = cycle;
      mon_run_length[pol]++;
    end else if (mon_run_length[pol] != 0) begin
      if (mon_run_length[pol] >= 64)
        $display("mon trace %0d: %0d symbols erased on output %0d from clock %0d", cycle,
                 mon_run_length[pol], pol, mon_run_from[pol]);
      mon_run_length[pol] = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (ENABLE_MON && test_name == "mon_figures" && mon_trace_on && dut.unit_rst_n) begin
      for (int shift = -3; shift <= 3; shift++)
      if (shift != 0 && mon_taps_moved(shift))
        $display("mon trace %0d: equalizer taps moved by %0d positions", cycle, shift);
      if (dut.status.eq.dd !== mon_dd_last)
        $display("mon trace %0d: equalizer DD %0d", cycle, dut.status.eq.dd);
      mon_dd_last = dut.status.eq.dd;
      if (int'(dut.status.foe.freq) != mon_freq_last && cycle < mon_trace_from + MON_TRACE_FREQ)
        $display("mon trace %0d: FOE freq %0d", cycle, int'(dut.status.foe.freq));
      mon_freq_last = int'(dut.status.foe.freq);
      for (int pol = 0; pol < 2; pol++) begin
        if (dut.status.frame.slip[pol] != 0 || dut.status.frame.erased[pol] != 0)
          $display("mon trace %0d: frame tx %0d slip decisions %0d, erasing decisions %0d", cycle,
                   pol, dut.status.frame.slip[pol], dut.status.frame.erased[pol]);
      end
      if (dut.frame_valid) begin
        for (int i = 0; i < LANES; i++) begin
          mon_trace_erased(0, dut.frame_x[i].erase, dut.frame_x[i].keep);
          mon_trace_erased(1, dut.frame_y[i].erase, dut.frame_y[i].keep);
        end
      end
      for (int f = 0; f < 4; f++) begin
        for (int n = 0; n < MON_TAPS; n++) begin
          mon_tap_last[f][n][0] = dut.eq_taps[f][n].re;
          mon_tap_last[f][n][1] = dut.eq_taps[f][n].im;
        end
      end
    end
  end

  // Mean of cd_num / cd_den and dgd_num / dgd_den over reports read by APB.
  task automatic mon_read_taps(int reports, output real cd_spread, output real dgd);
    bit [31:0] num;
    bit [31:0] den;
    bit [31:0] dgd_num;
    bit [31:0] dgd_den;
    cd_spread = 0;
    dgd = 0;
    for (int i = 0; i < reports; i++) begin
      repeat (MON_SWEEP + 3) @(negedge clk);
      apb.read("PDSP_MON_CD_NUM", num);
      apb.read("PDSP_MON_CD_DEN", den);
      apb.read("PDSP_MON_DGD_NUM", dgd_num);
      apb.read("PDSP_MON_DGD_DEN", dgd_den);
      if (den == 0 || dgd_den == 0) begin
        sb.fail("MON_CD_DEN or MON_DGD_DEN reads 0");
        return;
      end
      cd_spread += real'(num) / real'(den) / reports;
      dgd += real'(signed'(dgd_num)) / real'(dgd_den) / reports;
      $display("mon: report %0d: cd %0.3f dgd %0.3f", i, real'(num) / real'(den),
               real'(signed'(dgd_num)) / real'(dgd_den));
      mon_filter_moments(reports);
    end
  endtask

  // Mean of dgd_num / dgd_den over the next MON_DGD_REPORTS reports, taken at each
  // register update.
  task automatic mon_dgd_mean(output real dgd);
    mon_dgd_sum = 0;
    mon_dgd_count = 0;
    mon_dgd_collect = 1;
    while (mon_dgd_count < MON_DGD_REPORTS && !adc.exhausted) @(negedge clk);
    mon_dgd_collect = 0;
    dgd = mon_dgd_count == 0 ? 0.0 : mon_dgd_sum / mon_dgd_count;
    if (mon_dgd_count < MON_DGD_REPORTS)
      sb.fail($sformatf("DGD figure: the samples ran out after %0d of %0d reports", mon_dgd_count,
                        MON_DGD_REPORTS));
  endtask

  // Slow principal state n = |vY|^2 - |vX|^2 of the channel's DGD, as the channel
  // generator records it in its summary. Returns 0 when the summary has no such line.
  function automatic bit mon_principal_state(output real state);
    int fd;
    string key;
    string value;
    bit found;
    found = 0;
    state = 0.0;
    fd = $fopen({sc.folder, "/meta.txt"}, "r");
    if (fd == 0) return 0;
    while ($fscanf(fd, "%s %s", key, value) == 2) begin
      if (key == "dgd_state") begin
        state = value.atoreal();
        found = 1;
      end
    end
    $fclose(fd);
    return found;
  endfunction

  // Energy, centroid and spread about the centroid of each filter's taps, in half-symbols,
  // averaged over the reports of mon_read_taps. Printed beside the figures only.
  real mon_filter_energy[4];
  real mon_filter_centroid[4];
  real mon_filter_spread[4];

  function automatic void mon_filter_moments(int reports);
    real energy;
    real first;
    real second;
    real power;
    int offset;
    for (int f = 0; f < 4; f++) begin
      energy = 0;
      first  = 0;
      second = 0;
      for (int n = 0; n < MON_TAPS; n++) begin
        power = real'(dut.eq_taps[f][n].re) ** 2 + real'(dut.eq_taps[f][n].im) ** 2;
        offset = n - (MON_TAPS - 1) / 2;
        energy += power;
        first += offset * power;
        second += offset * offset * power;
      end
      if (energy > 0) begin
        mon_filter_energy[f] += energy / reports;
        mon_filter_centroid[f] += first / energy / reports;
        mon_filter_spread[f] += (second / energy - (first / energy) ** 2) / reports;
      end
    end
  endfunction

  function automatic void mon_filter_report(string label);
    for (int f = 0; f < 4; f++) begin
      $display("mon: %s filter %0d energy %0.0f centroid %0.3f spread %0.3f half-symbols", label, f,
               mon_filter_energy[f], mon_filter_centroid[f], mon_filter_spread[f]);
      mon_filter_energy[f] = 0;
      mon_filter_centroid[f] = 0;
      mon_filter_spread[f] = 0;
    end
  endfunction

  // Registers and model of the latest sweeps, for a report that matches no latency.
  function automatic void mon_slot_debug();
    int slot;
    $display("mon: cd_num %0d cd_den %0d dgd_num %0d dgd_den %0d", dut.mon_status.cd_num,
             dut.mon_status.cd_den, dut.mon_status.dgd_num, dut.mon_status.dgd_den);
    for (int d = 0; d < 4; d++) begin
      slot = int'((cycle - d) % MON_HISTORY);
      $display("mon: model %0d clocks back: %0d %0d %0d %0d", d, mon_sweep_cd[slot],
               mon_sweep_den[slot], mon_sweep_dgd[slot], mon_sweep_dgd_den[slot]);
    end
  endfunction

  // EVM SNR of the monitor section's accuracy table for the channel's Es/N0, linewidth,
  // oscillator share and dispersion
  function automatic real mon_evm_expected_db();
    real gamma;
    real walk;
    real enhanced;
    real period;
    gamma = 10.0 ** (sc.snr_centi_db / 1000.0);
    period = 1.0 / 30.5e9;
    walk = 2.0 * 3.141592653589793 * sc.linewidth_khz * 1.0e3 * period;
    enhanced = 3.141592653589793 * (1550.0e-9 ** 2) * (sc.cd_ps_nm < 0 ? -sc.cd_ps_nm : sc.cd_ps_nm)
        * 1.0e-3 * sc.linewidth_khz * 1.0e3 * sc.lo_share_percent / 100.0 /
        (2.0 * 299792458.0 * period);
    $display("mon: EVM terms: noise %0.5f, walk %0.5f, oscillator through the dispersion %0.5f",
             (1.0 + MON_TANGENTIAL) / (2.0 * gamma), MON_WALK * walk, enhanced);
    return 10.0 * $log10((1.0 + 1.0 / gamma) /
                         ((1.0 + MON_TANGENTIAL) / (2.0 * gamma) + MON_WALK * walk + enhanced));
  endfunction

  // Growth of cd_num / cd_den for a residual dispersion, in half-symbols squared, with
  // the RMS frequency of the raised-cosine power spectrum of the channel's roll-off.
  function automatic real mon_cd_expected(int residual_ps_nm);
    real beta;
    real period;
    real f;
    real power;
    real num;
    real den;
    real spread;
    beta = sc.rolloff_percent / 100.0;
    period = 1.0 / 30.5e9;
    num = 0;
    den = 0;
    for (int i = 0; i <= 4000; i++) begin
      f = i * (1.0 + beta) / (2.0 * period) / 4000.0;
      if (f <= (1.0 - beta) / (2.0 * period)) power = 1.0;
      else
        power = 0.5 * (1.0 + $cos(3.141592653589793 * period / beta * (f - (1.0 - beta) /
                                                                          (2.0 * period))));
      num += f * f * power;
      den += power;
    end
    spread = residual_ps_nm * 1.0e-3 * (1550.0e-9 ** 2) / 299792458.0 * $sqrt(num / den);
    return (spread / (period / 2.0)) ** 2;
  endfunction

  // The equalizer adapts anew to the residual that the retune sets, and frame erases what
  // it cannot vouch for meanwhile, so the superframe that the retune enters and the next
  // one are left out of the BER and erasure figures.
  function automatic void mon_leave_out(int first);
    foreach (sb.results[i]) begin
      if (sb.results[i].tx_index == first || sb.results[i].tx_index == first + 1) begin
        $display("mon: superframe %0d of the retune left out: %0d errors in %0d bits, %0d erased",
                 sb.results[i].tx_index, sb.results[i].errors, sb.results[i].bits,
                 sb.results[i].erased);
        sb.errors -= sb.results[i].errors;
        sb.bits -= sb.results[i].bits;
        sb.erased -= sb.results[i].erased;
        sb.symbols -= 2 * PAYLOAD_PER_SF;
        sb.superframes--;
      end
    end
  endfunction

  // Largest count of bit errors that a receiver exactly at the BER bound exceeds with a
  // probability of at most MON_BER_RISK (Poisson), summed in logs so that a long run does
  // not underflow.
  localparam real MON_BER_RISK = 1.0e-3;

  function automatic longint mon_error_allowance(real expected);
    real log_term;
    real below;
    longint count;
    if (expected <= 0.0) return 0;
    log_term = -expected;
    below = $exp(log_term);
    count = 0;
    while (1.0 - below > MON_BER_RISK) begin
      count++;
      log_term += $ln(expected / real'(count));
      below += $exp(log_term);
    end
    return count;
  endfunction

  task automatic mon_figures_test();
    bit [31:0] value;
    bit [31:0] slips;
    bit [31:0] thresh;
    int count_x;
    int count_y;
    int latency;
    real cd_before;
    real cd_after;
    real dgd;
    real dgd_after;
    real expected_freq;
    real snr_db;
    real evm_expected;
    real cd_growth;
    real cd_high;
    real dgd_reads;
    real dgd_expected;
    real dgd_symbols;
    real principal;
    bit [31:0] skew_word;
    bit [31:0] frame_status;
    bit swapped;
    int skew;
    longint err_power;
    longint sig_power;
    int retune_superframe;
    longint read_from;
    longint erased_from;
    longint erased_to;
    bit erased_seen;
    longint allowance;
    longint final_bits;

    // Every check below runs, and the failures are counted at the end of the test.
    sb.collect = 1;
    acq_wait_stage(STAGE_TRACK, 200000);
    acq_wait_scored(1);

    // tap spread and DGD figure at the programmed dispersion, then with a residual
    mon_read_taps(8, cd_before, dgd_reads);
    mon_filter_report("before");
    apb.read("PDSP_FRAME_SKEW", skew_word);
    apb.read("PDSP_FRAME_STATUS", frame_status);
    mon_dgd_mean(dgd);
    apb.read("PDSP_FRAME_SKEW", value);
    if (value != skew_word)
      sb.fail($sformatf("FRAME_SKEW changed from 0x%08x to 0x%08x during the DGD reports",
                        skew_word, value));
    $display("mon: DGD figure %0.3f over %0d reports, %0.3f over 8 APB reads", dgd,
             mon_dgd_count, dgd_reads);
    // the residual points towards zero, so the programmed value stays inside ±20,000 ps/nm
    apb.write("PDSP_CDC", cdc_word(sc.cd_ps_nm + (sc.cd_ps_nm > 0 ? -MON_RETUNE : MON_RETUNE)));
    acq_commit();
    retune_superframe = int'(input_symbol() / SF_LEN);
    mon_trace_on = trace;
    mon_trace_from = cycle;
    if (trace)
      $display("mon trace %0d: retune committed in superframe %0d", cycle, retune_superframe);
    acq_wait_scored(sb.superframes + 1);
    mon_read_taps(8, cd_after, dgd_after);
    mon_filter_report("after");
    $display("mon: tap spread %0.3f before and %0.3f after a residual of %0d ps/nm", cd_before,
             cd_after, MON_RETUNE);
    skew = int'(signed'(skew_word[7:0]));
    swapped = frame_status[3];

    // The channel's DGD is drawn about a random axis, so n comes from the generator.
    dgd_symbols = sc.dgd_ps * 1.0e-12 * 30.5e9 * (1.0 + sc.ppm * 1.0e-6);
    principal = 0.0;
    if (sc.dgd_ps != 0 && !mon_principal_state(principal))
      sb.fail("the channel summary gives no principal state of the DGD");
    dgd_expected = principal * dgd_symbols + skew;
    if (swapped) dgd_expected = -dgd_expected;
    $display("mon: DGD figure %0.3f symbols after the retune over 8 APB reads, not checked",
             dgd_after);
    $display(
        "mon: DGD figure %0.3f symbols, %0.3f expected (n %0.3f, %0.3f symbols, skew %0d, swap %0d)",
        dgd, dgd_expected, principal, dgd_symbols, skew, swapped);
    if ((dgd - dgd_expected) ** 2 > MON_DGD_TOLERANCE ** 2)
      sb.fail($sformatf("DGD figure %0.3f symbols, %0.3f expected within %0.2f", dgd,
                        dgd_expected, MON_DGD_TOLERANCE));
    cd_growth = mon_cd_expected(MON_RETUNE);
    cd_high = (skew == 0) ? MON_CD_HIGH : MON_CD_HIGH_SKEW;
    $display("mon: tap spread grew by %0.3f, %0.3f expected for %0d ps/nm, %0.3f to %0.3f allowed",
             cd_after - cd_before, cd_growth, MON_RETUNE, (1.0 - MON_CD_LOW) * cd_growth,
             (1.0 + cd_high) * cd_growth);
    if (skew > 2 || skew < -2)
      sb.fail($sformatf("skew of %0d symbols, beyond the monitor section's accuracy", skew));
    if (cd_after - cd_before < (1.0 - MON_CD_LOW) * cd_growth ||
        cd_after - cd_before > (1.0 + cd_high) * cd_growth)
      sb.fail($sformatf("tap spread grew by %0.3f with %0d ps/nm of residual, %0.3f expected",
                        cd_after - cd_before, MON_RETUNE, cd_growth));

    // the slips delivered, then a quiet stretch at frame's output
    while (sb.last_tx <= last_event_superframe() && !adc.exhausted) @(negedge clk);
    while (cycle - mon_erased_at < 64) @(negedge clk);

    // EVM windows and tap sweeps against the model
    latency = -1;
    foreach (mon_latency_ok[d]) if (mon_latency_ok[d] && latency < 0) latency = d;
    $display("mon: %0d EVM windows matched, %0d unmatched, %0d model terms above 24 bits",
             mon_evm_matched, mon_evm_unmatched, mon_wide_terms);
    $display("mon: %0d tap reports, model latency %0d clocks", mon_tap_events, latency);
    if (latency < 0) begin
      for (int d = 0; d < MON_LATENCY; d++)
      if (mon_field_hits[d][0] + mon_field_hits[d][1] + mon_field_hits[d][2] +
          mon_field_hits[d][3] != 0)
        $display("mon: latency %0d matches cd_num %0d, cd_den %0d, dgd_num %0d, dgd_den %0d times",
                 d, mon_field_hits[d][0], mon_field_hits[d][1], mon_field_hits[d][2],
                 mon_field_hits[d][3]);
      mon_slot_debug();
    end
    if (mon_evm_unmatched != 0 || mon_evm_matched < 10)
      sb.fail($sformatf("EVM registers: %0d windows equal the model, %0d differ", mon_evm_matched,
                        mon_evm_unmatched));
    if (latency < 0 || mon_tap_events < 10)
      sb.fail($sformatf("tap moments: %0d reports, none of latencies 0 to %0d matches every one",
                        mon_tap_events, MON_LATENCY - 1));
    apb.read("PDSP_MON_ERR_POWER", value);
    err_power = value;
    apb.read("PDSP_MON_SIG_POWER", value);
    sig_power = value;
    snr_db = (err_power == 0) ? 0.0 : 10.0 * $log10(real'(sig_power) / real'(err_power));
    evm_expected = mon_evm_expected_db();
    $display("mon: EVM SNR %0.2f dB, channel Es/N0 %0.2f dB, %0.2f dB expected", snr_db,
             sc.snr_centi_db / 100.0, evm_expected);
    if (snr_db < evm_expected - MON_EVM_LOW || snr_db > evm_expected + MON_EVM_HIGH)
      sb.fail($sformatf("EVM SNR %0.2f dB, %0.2f dB expected", snr_db, evm_expected));

    // Frequency offset in 65,536 steps per turn per symbol. In steady state the estimate
    // stays within the fast-mode threshold of the offset, 4 steps per unit of fast_thresh,
    // or of its alias a quarter turn (16,384 steps) away.
    apb.read("PDSP_FOE_FREQ", value);
    expected_freq = real'(sc.if_mhz) * 65536.0 / 30500.0;
    apb.read("PDSP_FOE_THRESH", thresh);
    $display("mon: FOE_FREQ %0d, channel %0.1f", int'(value), expected_freq);
    if ((real'(int'(value)) - expected_freq) ** 2 > (4.0 * real'(thresh[9:0])) ** 2 &&
        (real'(int'(value)) - expected_freq - 16384.0) ** 2 > (4.0 * real'(thresh[9:0])) ** 2 &&
        (real'(int'(value)) - expected_freq + 16384.0) ** 2 > (4.0 * real'(thresh[9:0])) ** 2)
      sb.fail($sformatf("FOE_FREQ %0d, channel offset %0.1f", int'(value), expected_freq));

    // slip and erasure counters against frame's output
    apb.read("PDSP_MON_SLIPS", slips);
    read_from = cycle - 8;
    apb.read("PDSP_MON_ERASED", value);
    erased_seen = 0;
    for (longint c = read_from; c <= cycle; c++)
    if (mon_erased_history[c%MON_COUNT_HISTORY] == longint'(value)) erased_seen = 1;
    erased_from = mon_erased_history[read_from%MON_COUNT_HISTORY];
    erased_to = mon_erased_history[cycle%MON_COUNT_HISTORY];
    acq_snapshot("PDSP_CNT_SLIP_X", count_x);
    apb.read("PDSP_CNT_SLIP_Y", slips);
    count_y = int'(slips);
    apb.read("PDSP_MON_SLIPS", slips);
    $display("mon: MON_SLIPS %0d and %0d, CNT_SLIP %0d and %0d, frame decided %0d and %0d",
             slips[15:0], slips[31:16], count_x, count_y, mon_slip_count[0], mon_slip_count[1]);
    $display("mon: MON_ERASED %0d, %0d to %0d erased symbols had left frame during the read",
             value, erased_from, erased_to);
    if (longint'(slips[15:0]) != mon_slip_count[0] || longint'(slips[31:16]) != mon_slip_count[1])
      sb.fail("MON_SLIPS differs from the slips frame decided");
    if (count_x != mon_slip_count[0] || count_y != mon_slip_count[1])
      sb.fail("CNT_SLIP_X or CNT_SLIP_Y differs from the slips frame decided");
    if (mon_slip_count[0] + mon_slip_count[1] == 0) sb.fail("frame decided no slip");
    if (!erased_seen) sb.fail("MON_ERASED differs from frame's output");
    mon_leave_out(retune_superframe);
    if (mon_erased_count == 0) sb.fail("no erased symbol left frame");

    // BER bound as a count
    // The final check still scores need_superframes more, and maybe one that ends in the
    // same clock. They are counted whole here, so the allowance can only come out lower
    // than that of the bits finally scored.
    final_bits = sb.bits + longint'(need_superframes + 1) * 4 * PAYLOAD_PER_SF;
    allowance = mon_error_allowance(sc.ber_bound * real'(final_bits));
    $display("mon: BER bound %0.3e, %0.2f errors expected at it in at most %0d bits, %0d allowed",
             sc.ber_bound, sc.ber_bound * real'(final_bits), final_bits, allowance);
    if (real'(allowance) / real'(final_bits) > ber_limit)
      ber_limit = real'(allowance) / real'(final_bits);
  endtask
