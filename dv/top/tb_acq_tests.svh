// SEQUENCER AND MONITOR TESTS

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
  int acq_disp_last;

  // The restart requests are read from the sequencer's control record at the top.
  always @(posedge clk) begin
    if (!bus.rst_n) begin
      acq_restart_last <= '0;
      acq_los_last <= 1'b1;
    end else begin
      if (acq_stage_seen.size() == 0 || acq_stage_seen[$] != int'(dut.status.acq.stage)) begin
        acq_stage_seen.push_back(int'(dut.status.acq.stage));
        acq_stage_at.push_back(cycle);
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
        acq_disp_last = int'(dut.status.cdc.active_disp);
      end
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
    case (test_name)
      "acq_scan_pos": begin
        sc.cd_ps_nm = 20000;
        sc.superframes = 18;
      end
      "acq_scan_neg": begin
        sc.cd_ps_nm = -20000;
        sc.superframes = 18;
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
      "acq_cma_watchdog": sc.superframes = 10;
      "mon_capture": sc.superframes = 24;
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endfunction

  // Registers written before the first commit.
  task automatic acq_configure();
    bit [31:0] value;
    case (test_name)
      "acq_scan_pos", "acq_scan_neg": begin
        apb.write("PDSP_ACQ_CTRL", 32'h0);
        apb.write("PDSP_CDC", 32'h0);
        apb.write("PDSP_ACQ_SCAN_STEP", 32'(ACQ_COARSE_STEP) | (32'(ACQ_FINE_STEP) << 16));
        apb.read("PDSP_TR_LOOP", value);
        value &= ~apb.addr("PDSP_TR_LOOP_METRIC_WINDOW_MASK");
        value |= 32'(ACQ_METRIC_WINDOW) << apb.addr("PDSP_TR_LOOP_METRIC_WINDOW_SHIFT");
        apb.write("PDSP_TR_LOOP", value);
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
  endtask

  localparam int ACQ_COARSE_STEP = 2500;
  localparam int ACQ_FINE_STEP = 250;
  localparam int ACQ_METRIC_WINDOW = 9;
  localparam int ACQ_SHORT_WATCHDOG = 4000;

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
    int register_result;
    int active;
    longint scan_end;
    longint commit_at;
    int scored;
    int lost;
    bit [31:0] value;
    bit done;

    // scan, from reset
    acq_wait_stage(STAGE_TIMING, 400000);
    scan_end = cycle;
    if (!acq_entered(STAGE_SCAN, 0, cycle)) sb.fail("the scan stage was never shown");
    result = int'(dut.status.acq.scan_result);
    apb.read("PDSP_ACQ_SCAN_RESULT", value);
    register_result = acq_signed16(value);
    $display("acq: scan ended at clock %0d with %0d ps/nm (register %0d), channel %0d ps/nm",
             scan_end, result, register_result, sc.cd_ps_nm);
    if (register_result != result)
      sb.fail($sformatf("ACQ_SCAN_RESULT reads %0d, status shows %0d", register_result, result));
    if (result - sc.cd_ps_nm > ACQ_FINE_STEP || sc.cd_ps_nm - result > ACQ_FINE_STEP)
      sb.fail($sformatf(
              "scan result %0d ps/nm is more than the fine step %0d from the channel's %0d",
              result,
              ACQ_FINE_STEP,
              sc.cd_ps_nm
              ));
    repeat (400) @(negedge clk);
    apb.read("PDSP_CDC_STATUS", value);
    active = acq_signed16(value);
    if (active != result) sb.fail($sformatf("cdc uses %0d ps/nm after the scan chose %0d", active,
                                            result));

    // acquisition and one superframe of traffic
    acq_wait_stage(STAGE_TRACK, 200000);
    acq_wait_scored(1);

    // commit of an unrelated register, with the programmed dispersion at 0
    apb.read("PDSP_MON_CTRL", value);
    value = value & ~apb.addr("PDSP_MON_CTRL_ACCUM_SHIFT_MASK") |
        (32'(8) << apb.addr("PDSP_MON_CTRL_ACCUM_SHIFT_SHIFT"));
    apb.write("PDSP_MON_CTRL", value);
    commit_at = cycle;
    acq_commit();
    scored = sb.superframes;
    acq_wait_scored(scored + 2);
    apb.read("PDSP_ACQ_SCAN_RESULT", value);
    if (acq_signed16(value) != result)
      sb.fail($sformatf("commit changed the scan result from %0d to %0d", result, acq_signed16(
                        value)));
    apb.read("PDSP_CDC_STATUS", value);
    if (acq_signed16(value) != result)
      sb.fail($sformatf("cdc uses %0d ps/nm after the commit, not the scan's %0d", acq_signed16(
                        value), result));
    if (acq_count(acq_disp_changed_at, commit_at, cycle) != 0)
      sb.fail("the dispersion in use changed after the commit");
    if (acq_count(acq_frame_lost_at, commit_at, cycle) != 0)
      sb.fail("frame lock lost after the commit");
    if (acq_lowest_stage(commit_at, cycle) < STAGE_TRACK)
      sb.fail($sformatf("sequencer left tracking after the commit (stage %0d)", acq_lowest_stage(
                        commit_at, cycle)));
    for (int i = scored; i < sb.results.size(); i++) begin
      if (sb.results[i].erased != 0)
        sb.fail($sformatf("superframe %0d after the commit has %0d erased symbols",
                          sb.results[i].tx_index, sb.results[i].erased));
    end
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

    // release the hold
    apb.write("PDSP_ACQ_WATCHDOG", apb.addr("PDSP_ACQ_WATCHDOG_RESET"));
    apb.write("PDSP_ACQ_CTRL", 32'(1) << apb.addr("PDSP_ACQ_CTRL_SKIP_SCAN_SHIFT"));
    acq_commit();
    acq_wait_stage(STAGE_TRACK, 200000);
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
