// CONFIGURATION CHANGES IN OPERATION AND LOW-SNR ACQUISITION

  // SETTINGS
  localparam real CFG_WORDS_PER_CLOCK = 61.0 / 61.44;  // tr output words per clock at 0 ppm
  localparam int CFG_CDC_BLOCK = 640 / (2 * LANES);  // clocks per cdc block, the longest gap
  localparam int CFG_RESET_WINDOW = 12;  // tr.metric_window
  localparam int CFG_SHORT_WINDOW = 5;
  localparam int CFG_RESET_ACCUM = 10;  // mon.accum_shift
  localparam int CFG_NEW_WINDOWS = 256;
  localparam int CFG_SCAN_HALF = 1000;  // ps/nm either side of the channel
  localparam int CFG_SCAN_COARSE = 1000;
  localparam int CFG_SCAN_FINE = 500;
  localparam int CFG_SCAN_SETTLE = 32;
  localparam int CFG_REF_SNR_CENTI = 1175;  // middle of the 11.5 to 12 dB reference
  localparam int CFG_LOW_SNR_CENTI = 1000;
  localparam real CFG_TIME_FACTOR = 2.0;

  // EVENT RECORD
  bit cfg_watch;
  longint cfg_release_at;
  longint cfg_metric_at[$];  // clocks of metric_valid
  longint cfg_beats;  // valid cpe beats since reset
  longint cfg_power_beat[$];  // beat count at each change of the EVM powers
  longint cfg_sig_seen[$];
  longint cfg_err_seen[$];
  logic [31:0] cfg_sig_last;
  logic [31:0] cfg_err_last;
  int cfg_failures;
  string cfg_first_failure;

  always @(posedge clk) begin
    if (!bus.rst_n) cfg_release_at <= cycle + 1;
    if (cfg_watch && bus.rst_n) begin
      if (dut.status.tr.metric_valid) cfg_metric_at.push_back(cycle);
      if (32'(dut.mon_status.sig_power) != cfg_sig_last ||
          32'(dut.mon_status.err_power) != cfg_err_last) begin
        cfg_power_beat.push_back(cfg_beats);
        cfg_sig_seen.push_back(longint'(32'(dut.mon_status.sig_power)));
        cfg_err_seen.push_back(longint'(32'(dut.mon_status.err_power)));
      end
    end
    if (bus.rst_n && dut.cpe_valid) cfg_beats <= cfg_beats + 1;
    cfg_sig_last <= 32'(dut.mon_status.sig_power);
    cfg_err_last <= 32'(dut.mon_status.err_power);
  end

  task automatic cfg_record_start();
    cfg_metric_at.delete();
    cfg_power_beat.delete();
    cfg_sig_seen.delete();
    cfg_err_seen.delete();
    cfg_watch = 1;
  endtask

  function automatic void cfg_fail(string text);
    $display("FAIL: %s", text);
    if (cfg_failures == 0) cfg_first_failure = text;
    cfg_failures++;
  endfunction

  // SCENARIOS
  function automatic bit cfg_owns(string name);
    return name inside {"eq_block_shift", "tr_window_track", "tr_window_scan", "mon_window_track",
                        "foe_snr_low"};
  endfunction

  // Superframes that hold the given number of clocks.
  function automatic int cfg_superframes(longint clocks);
    return int'(real'(clocks) * 2.0 * LANES * 30.5 / 61.44 / SF_LEN) + 1;
  endfunction

  function automatic void set_cfg_scenario();
    sc.srandom(seed);
    case (test_name)
      "eq_block_shift": begin
        sc.linewidth_khz = 0;
        sc.if_mhz = $urandom_range(0, 4000) - 2000;
        sc.rot_angle_milli = -1;
        sc.extra = "--noiseless";
        sc.superframes = 7 + sc.acq_extra + (LANES >= 80 ? 4 : 3) + 3;
      end
      "tr_window_track", "mon_window_track":
      sc.superframes = 7 + sc.acq_extra + cfg_superframes(20000);
      "tr_window_scan": begin
        if (!ENABLE_CDC) $fatal(1, "tr_window_scan needs the scan of the default build");
        sc.cd_ps_nm = $urandom_range(0, 30000) - 15000;
        sc.lo_share_percent = 0;
        sc.superframes = cfg_superframes(20000);
      end

      // The reference channel plays first, and the channel at 10 dB is made once the
      // reference time is known.
      "foe_snr_low": begin
        sc.if_mhz = $urandom_range(0, 2000) - 1000;
        sc.linewidth_khz = 30500;
        sc.lo_share_percent = 0;
        sc.snr_centi_db = CFG_REF_SNR_CENTI;
        sc.superframes = cfg_superframes(60000);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endfunction

  // Registers written before the first commit. The scan test commits its settings
  // while the datapath reset holds the sequencer, so its scan starts from them.
  task automatic cfg_configure();
    if (test_name != "tr_window_scan") return;
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_DP_RESET_MASK"));
    apb.write("PDSP_ACQ_CTRL", 32'h0);
    apb.write("PDSP_CDC", cdc_word(0));
    apb.write("PDSP_ACQ_SETTLE", 32'(CFG_SCAN_SETTLE));
    acq_write_scan(sc.cd_ps_nm - CFG_SCAN_HALF, sc.cd_ps_nm + CFG_SCAN_HALF, CFG_SCAN_COARSE,
                   CFG_SCAN_FINE, CFG_RESET_WINDOW);
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_COMMIT_MASK") | apb.addr("PDSP_CTRL_DP_RESET_MASK"));
    while (!dut.egress_rst_done) @(negedge clk);
  endtask

  // HELPERS
  function automatic bit [31:0] cfg_field(bit [31:0] word, string field, int value);
    bit [31:0] mask;
    mask = apb.addr({field, "_MASK"});
    return (word & ~mask) | ((32'(value) << apb.addr({field, "_SHIFT"})) & mask);
  endfunction

  function automatic int cfg_get(bit [31:0] word, string field);
    return int'((word & apb.addr({field, "_MASK"})) >> apb.addr({field, "_SHIFT"}));
  endfunction

  task automatic cfg_commit();
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_COMMIT_MASK"));
  endtask

  task automatic cfg_wait_clocks(longint clocks);
    longint stop_at = cycle + clocks;
    while (cycle < stop_at) begin
      @(negedge clk);
      if (adc.exhausted) $fatal(1, "samples ran out at clock %0d", cycle);
    end
  endtask

  task automatic cfg_read_slips(output int x, output int y);
    bit [31:0] value;
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_SNAPSHOT_MASK"));
    apb.read("PDSP_CNT_SLIP_X", value);
    x = int'(value);
    apb.read("PDSP_CNT_SLIP_Y", value);
    y = int'(value);
  endtask

  function automatic longint cfg_words_to_clocks(longint words);
    return longint'($ceil(real'(words) / CFG_WORDS_PER_CLOCK));
  endfunction

  // EQUALIZER STEP AT ANOTHER BLOCK LENGTH
  // From tracking and one delivered superframe on, EQ_STEP takes the reset step values with
  // block_shift from +block_shift, and the superframe in flight and the next three (four
  // at 80 lanes) must arrive whole and free of errors on the clean channel.
  task automatic cfg_block_shift_test();
    int shift;
    int span;
    int first;
    int erased;
    int errors;
    int missing;
    int slips[2];
    bit found;
    bit [31:0] value;
    bit [31:0] eq_status;
    if (!$value$plusargs("block_shift=%d", shift)) shift = 0;
    span = (LANES >= 80) ? 4 : 3;
    wait_tracking();
    first = sb.results.size();
    while (sb.results.size() == first) begin
      @(negedge clk);
      if (adc.exhausted) $fatal(1, "samples ran out before a superframe was delivered in tracking");
    end
    cfg_read_slips(slips[0], slips[1]);
    value = cfg_field(apb.addr("PDSP_EQ_STEP_RESET"), "PDSP_EQ_STEP_BLOCK_SHIFT", shift);
    apb.write("PDSP_EQ_STEP", value);
    cfg_commit();
    first = sb.results[$].tx_index + 1;
    $display("eq step: EQ_STEP 0x%08x committed at clock %0d in superframe %0d", value, cycle, first);

    while (sb.results[$].tx_index < first + span) begin
      @(negedge clk);
      if (adc.exhausted) $fatal(1, "samples ran out before superframe %0d was delivered", first + span);
    end
    cfg_read_slips(slips[0], slips[1]);
    apb.read("PDSP_EQ_STATUS", eq_status);
    erased = 0;
    errors = 0;
    missing = 0;
    for (int tx = first; tx <= first + span; tx++) begin
      found = 0;
      foreach (sb.results[i]) begin
        if (sb.results[i].tx_index != tx) continue;
        found = 1;
        erased += sb.results[i].erased;
        errors += sb.results[i].errors;
        $display("eq step: superframe %0d, %0d symbols erased, %0d bit errors", tx,
                 sb.results[i].erased, sb.results[i].errors);
      end
      if (!found) missing++;
    end
    $display("eq step: slips X %0d Y %0d since the commit, EQ_STATUS 0x%x", slips[0], slips[1],
             eq_status);
    if (erased != 0 || errors != 0 || missing != 0 || slips[0] != 0 || slips[1] != 0)
      cfg_fail($sformatf(
          "block_shift %0d: expected superframes %0d to %0d whole and error-free, saw %0d erased symbols, %0d bit errors, %0d superframes missing, slips X %0d Y %0d",
          shift, first, first + span, erased, errors, missing, slips[0], slips[1]));
  endtask

  // METRIC WINDOW SHORTENED IN TRACKING
  // After a commit of metric_window 5 the window in progress ends within 2^12 words, and
  // from that pulse on metric_valid comes every 2^5 valid words. The words are counted in
  // clocks, with the gap of one cdc block allowed on top of the word rate.
  task automatic cfg_tr_window_track_test();
    bit [31:0] value;
    bit [31:0] metric;
    bit [31:0] metric_last;
    longint commit_at;
    longint first_bound;
    longint stop_at;
    longint first_at;
    longint gap;
    longint gap_max;
    longint observed;
    int pulses;
    int expected;
    int seen_valid;
    int metric_changes;
    wait_tracking();
    apb.read("PDSP_TR_LOOP", value);
    if (cfg_get(value, "PDSP_TR_LOOP_METRIC_WINDOW") != CFG_RESET_WINDOW)
      $fatal(1, "TR_LOOP reads 0x%08x, not the reset metric_window", value);
    value = cfg_field(value, "PDSP_TR_LOOP_METRIC_WINDOW", CFG_SHORT_WINDOW);
    cfg_record_start();
    apb.write("PDSP_TR_LOOP", value);
    cfg_commit();
    commit_at = cycle;
    first_bound = commit_at + cfg_words_to_clocks(1 << CFG_RESET_WINDOW) + CFG_CDC_BLOCK + 32;
    gap_max = cfg_words_to_clocks(1 << CFG_SHORT_WINDOW) + CFG_CDC_BLOCK + 1;
    stop_at = first_bound + 3000;
    $display("tr window: TR_LOOP 0x%08x committed at clock %0d", value, commit_at);

    // registers, while the record runs
    seen_valid = 0;
    metric_changes = 0;
    apb.read("PDSP_TR_METRIC", metric_last);
    while (cycle < first_bound) @(negedge clk);
    while (cycle < stop_at) begin
      apb.read("PDSP_TR_STATUS", value);
      if (value & apb.addr("PDSP_TR_STATUS_METRIC_VALID_MASK")) seen_valid++;
      apb.read("PDSP_TR_METRIC", metric);
      if (metric != metric_last) metric_changes++;
      metric_last = metric;
    end
    cfg_watch = 0;

    first_at = -1;
    pulses = 0;
    gap = 0;
    foreach (cfg_metric_at[i]) begin
      if (cfg_metric_at[i] <= commit_at) continue;
      if (first_at < 0) first_at = cfg_metric_at[i];
      else if (cfg_metric_at[i] - cfg_metric_at[i-1] > gap) gap = cfg_metric_at[i] - cfg_metric_at[i-1];
      pulses++;
    end
    observed = stop_at - (first_at < 0 ? first_bound : first_at);
    expected = int'(real'(observed) * CFG_WORDS_PER_CLOCK / real'(1 << CFG_SHORT_WINDOW));
    $display(
        "tr window: first metric_valid %0d clocks after the commit, %0d pulses in %0d clocks (about %0d expected), longest gap %0d clocks, TR_STATUS.metric_valid read %0d times, TR_METRIC changed %0d times",
        first_at < 0 ? -1 : first_at - commit_at, pulses, observed, expected, gap, seen_valid,
        metric_changes);
    if (first_at < 0 || first_at > first_bound)
      cfg_fail($sformatf("metric_window 5: expected metric_valid within %0d clocks of the commit, saw %s",
             first_bound - commit_at, first_at < 0 ? "none" : $sformatf(
             "the first after %0d", first_at - commit_at)));
    else if (gap > gap_max || pulses < expected - 2 || pulses > expected + 2)
      cfg_fail($sformatf(
          "metric_window 5: expected metric_valid every 32 valid words (%0d pulses, gaps up to %0d clocks), saw %0d pulses, longest gap %0d clocks",
          expected, gap_max, pulses, gap));
    else if (seen_valid == 0 || metric_changes < 10)
      cfg_fail($sformatf(
          "metric_window 5: TR_STATUS.metric_valid read set %0d times and TR_METRIC changed %0d times in %0d clocks",
          seen_valid, metric_changes, stop_at - first_bound));
  endtask

  // METRIC WINDOW SHORTENED DURING THE CD SCAN
  // The bound takes the window in progress at its old length, then every candidate of both
  // passes at the new length and the retune to the result, as the sequencer section
  // times a candidate. 32 clocks cover the sequencing that the section leaves out.
  task automatic cfg_tr_window_scan_test();
    bit [31:0] value;
    bit [31:0] status;
    longint commit_at;
    longint bound;
    longint candidate;
    int candidates;
    int stage;
    longint released_at;
    released_at = cycle;
    cfg_wait_clocks($urandom_range(4200, 6200));
    apb.read("PDSP_ACQ_STATUS", status);
    stage = cfg_get(status, "PDSP_ACQ_STATUS_STAGE");
    if (stage != int'(STAGE_SCAN)) $fatal(1, "the sequencer is in stage %0d, not in the scan", stage);
    apb.read("PDSP_TR_LOOP", value);
    value = cfg_field(value, "PDSP_TR_LOOP_METRIC_WINDOW", CFG_SHORT_WINDOW);
    cfg_record_start();
    apb.write("PDSP_TR_LOOP", value);
    cfg_commit();
    commit_at = cycle;
    candidates = (2 * CFG_SCAN_HALF) / CFG_SCAN_COARSE + 1 + 2 * (CFG_SCAN_COARSE / CFG_SCAN_FINE) + 1;
    candidate = ACQ_RETUNE_CLOCKS + CFG_SCAN_SETTLE + 1 +
        2 * (cfg_words_to_clocks(1 << CFG_SHORT_WINDOW) + CFG_CDC_BLOCK) + 3;
    bound = cfg_words_to_clocks(1 << CFG_RESET_WINDOW) + CFG_CDC_BLOCK + candidates * candidate +
        ACQ_RETUNE_CLOCKS + 32;
    $display("tr window scan: channel %0d ps/nm, TR_LOOP 0x%08x committed at clock %0d, %0d clocks after the datapath reset",
             sc.cd_ps_nm, value, commit_at, commit_at - released_at);

    while (cycle < commit_at + bound) begin
      apb.read("PDSP_ACQ_STATUS", status);
      stage = cfg_get(status, "PDSP_ACQ_STATUS_STAGE");
      if (stage != int'(STAGE_SCAN)) break;
    end
    cfg_watch = 0;
    apb.read("PDSP_ACQ_SCAN_RESULT", value);
    $display("tr window scan: stage %0d at clock %0d, %0d clocks after the commit, %0d metric_valid pulses, ACQ_SCAN_RESULT %0d",
             stage, cycle, cycle - commit_at, cfg_metric_at.size(), acq_signed16(value));
    if (stage == int'(STAGE_SCAN))
      cfg_fail($sformatf("metric_window 5 in the scan: expected the hand-over to timing within %0d clocks, still in the scan with %0d metric_valid pulses",
             bound, cfg_metric_at.size()));
    else if (stage != int'(STAGE_TIMING))
      cfg_fail($sformatf("metric_window 5 in the scan: expected stage %0d after the scan, saw %0d",
             int'(STAGE_TIMING), stage));
  endtask

  // EVM WINDOW SHORTENED IN TRACKING
  // After a commit of accum_shift s the window in progress ends within 2^10 beats, and from
  // there every 2^s beats the powers take windows 2^(10-s) times smaller than before. A
  // change of the pair may come only at a window end, within one beat, and at most three
  // windows in a row may repeat it. The mean of the new readings is held to the old
  // within 10% and one new LSB.
  task automatic cfg_mon_window_track_test();
    int shift;
    bit [31:0] value;
    bit [31:0] sig;
    bit [31:0] err;
    bit [31:0] sig_last;
    bit [31:0] err_last;
    longint from_beat;
    longint gap;
    longint gap_max;
    longint observed;
    int windows;
    int changes;
    int register_changes;
    real old_sig;
    real old_err;
    real new_sig;
    real new_err;
    real scale;
    real tolerance_sig;
    real tolerance_err;
    longint base;
    longint into_window;
    longint step;
    int off_grid;
    if (!ENABLE_MON) $fatal(1, "mon_window_track needs the monitor");
    if (!$value$plusargs("accum_shift=%d", shift)) shift = 4;
    wait_tracking();

    // old windows
    cfg_record_start();
    while (cfg_power_beat.size() < 5) begin
      @(negedge clk);
      if (adc.exhausted) $fatal(1, "samples ran out before five EVM windows ended");
    end
    old_sig = 0.0;
    old_err = 0.0;
    for (int i = 1; i < 5; i++) begin
      old_sig += real'(cfg_sig_seen[i]) / 4.0;
      old_err += real'(cfg_err_seen[i]) / 4.0;
    end

    // The commit lands inside a window, past the end of a window of the new length.
    from_beat = cfg_power_beat[4] + $urandom_range(4 << shift, (1 << CFG_RESET_ACCUM) - 64);
    while (cfg_beats < from_beat) @(negedge clk);
    apb.read("PDSP_MON_CTRL", value);
    if (cfg_get(value, "PDSP_MON_CTRL_ACCUM_SHIFT") != CFG_RESET_ACCUM)
      $fatal(1, "MON_CTRL reads 0x%08x, not the reset accum_shift", value);
    value = cfg_field(value, "PDSP_MON_CTRL_ACCUM_SHIFT", shift);
    apb.write("PDSP_MON_CTRL", value);
    cfg_commit();
    base = cfg_beats;
    into_window = base - cfg_power_beat[4];
    cfg_record_start();
    $display("mon window: MON_CTRL 0x%08x committed at clock %0d, %0d beats into a window, old windows read %0.1f and %0.1f",
             value, cycle, into_window, old_sig, old_err);

    // the window in progress, then 256 new windows
    from_beat = base + (1 << CFG_RESET_ACCUM) + 8;
    while (cfg_beats < from_beat) @(negedge clk);
    register_changes = 0;
    apb.read("PDSP_MON_SIG_POWER", sig_last);
    apb.read("PDSP_MON_ERR_POWER", err_last);
    while (cfg_beats < from_beat + CFG_NEW_WINDOWS * (1 << shift)) begin
      apb.read("PDSP_MON_SIG_POWER", sig);
      apb.read("PDSP_MON_ERR_POWER", err);
      if (sig != sig_last || err != err_last) register_changes++;
      sig_last = sig;
      err_last = err;
      if (adc.exhausted) $fatal(1, "samples ran out in the new EVM windows");
    end
    cfg_watch = 0;

    // Two windows in a row can read the same pair, so a gap between changes may span
    // several windows, but it must be a whole number of them.
    changes = 0;
    gap = 0;
    off_grid = 0;
    new_sig = 0.0;
    new_err = 0.0;
    foreach (cfg_power_beat[i]) begin
      if (cfg_power_beat[i] < from_beat) continue;
      if (changes > 0) begin
        step = cfg_power_beat[i] - cfg_power_beat[i-1];
        if (step > gap) gap = step;
        if ((step + 1) % (1 << shift) > 2) off_grid++;
      end
      changes++;
      new_sig += real'(cfg_sig_seen[i]);
      new_err += real'(cfg_err_seen[i]);
    end
    observed = cfg_beats - from_beat;
    windows = int'(observed >> shift);
    gap_max = 4 * (1 << shift) + 1;
    scale = real'(1 << (CFG_RESET_ACCUM - shift));
    if (changes > 0) begin
      new_sig = new_sig / changes * scale;
      new_err = new_err / changes * scale;
    end
    tolerance_sig = 0.1 + scale / (old_sig > 1.0 ? old_sig : 1.0);
    tolerance_err = 0.1 + scale / (old_err > 1.0 ? old_err : 1.0);
    $display(
        "mon window: %0d changes in %0d beats (%0d windows), longest gap %0d beats, %0d gaps off the window grid, %0d register changes, scaled means %0.1f and %0.1f",
        changes, observed, windows, gap, off_grid, register_changes, new_sig, new_err);
    if (changes < windows / 2 || changes > windows + 1 || gap > gap_max || off_grid != 0)
      cfg_fail($sformatf(
          "accum_shift %0d: expected MON_SIG_POWER and MON_ERR_POWER to change at multiples of %0d beats (%0d windows), saw %0d changes, longest gap %0d beats, %0d gaps off the grid",
          shift, 1 << shift, windows, changes, gap, off_grid));
    else if (new_sig < old_sig * (1.0 - tolerance_sig) || new_sig > old_sig * (1.0 + tolerance_sig) ||
             new_err < old_err * (1.0 - tolerance_err) || new_err > old_err * (1.0 + tolerance_err))
      cfg_fail($sformatf(
          "accum_shift %0d: expected readings of 1/%0.0f of %0.1f and %0.1f, saw means of %0.1f and %0.1f after scaling",
          shift, scale, old_sig, old_err, new_sig, new_err));
    else if (register_changes < 10)
      cfg_fail($sformatf("accum_shift %0d: MON_SIG_POWER and MON_ERR_POWER changed %0d times over the APB",
             shift, register_changes));
  endtask

  // FOE AT 10 DB
  // Clocks from the end of i_rst_n to tracking, read in ACQ_STATUS, with the clock of each
  // stage entry. FOE_STATUS and EQ_STATUS are read alongside.
  task automatic cfg_time_to_tracking(input string label, input longint limit, output longint clocks);
    bit [31:0] acq;
    bit [31:0] foe;
    bit [31:0] eq;
    longint entered[7];
    int stage;
    int last;
    foreach (entered[i]) entered[i] = -1;
    last = -1;
    clocks = -1;
    while (cycle - cfg_release_at <= limit) begin
      apb.read("PDSP_ACQ_STATUS", acq);
      apb.read("PDSP_FOE_STATUS", foe);
      stage = cfg_get(acq, "PDSP_ACQ_STATUS_STAGE");
      if (stage != last && stage < 7 && entered[stage] < 0) entered[stage] = cycle - cfg_release_at;
      last = stage;
      if (stage == STAGE_TRACKING && cfg_get(acq, "PDSP_ACQ_STATUS_TRACKING") == 1) begin
        clocks = cycle - cfg_release_at;
        break;
      end
      if (adc.exhausted) break;
    end
    apb.read("PDSP_EQ_STATUS", eq);
    $display(
        "%s: %s, stage entries at %0d %0d %0d %0d %0d %0d %0d clocks, ACQ_STATUS 0x%02x, FOE_STATUS.lock %0d, EQ_STATUS 0x%x",
        label, clocks < 0 ? "no tracking" : $sformatf("tracking %0d clocks after reset", clocks),
        entered[0], entered[1], entered[2], entered[3], entered[4], entered[5], entered[6], acq,
        cfg_get(foe, "PDSP_FOE_STATUS_LOCK"), eq);
  endtask

  task automatic cfg_foe_snr_test();
    pdsp_scenario low;
    longint reference;
    longint limit;
    longint taken;
    cfg_time_to_tracking($sformatf("%0.2f dB", sc.snr_centi_db / 100.0), sc.clocks - 1000, reference);
    if (reference < 0) $fatal(1, "the reference at %0.2f dB reached no tracking", sc.snr_centi_db / 100.0);
    limit = longint'(CFG_TIME_FACTOR * real'(reference));

    // the same channel at 10 dB, long enough for the limit
    low = new(LANES, seed);
    low.root = sc.root;
    low.folder = "chan_low";
    low.if_mhz = sc.if_mhz;
    low.linewidth_khz = sc.linewidth_khz;
    low.lo_share_percent = sc.lo_share_percent;
    low.snr_centi_db = CFG_LOW_SNR_CENTI;
    low.superframes = int'((limit + 4000) * 2 * LANES * 30.5 / 61.44 / SF_LEN) + 2;
    low.describe();
    low.generate_channel();

    chip_reset(16);
    sb.reset_cut(0);
    $fclose(adc.fd);
    adc.open({low.folder, "/samples.bin"});
    watchdog_limit = cycle + low.clocks + 2000;
    release_with_access();
    configure();
    cfg_time_to_tracking($sformatf("%0.2f dB", low.snr_centi_db / 100.0), limit, taken);
    if (taken < 0)
      cfg_fail($sformatf("foe at 10 dB: expected tracking within %0d clocks (twice the %0d at %0.2f dB), none",
             limit, reference, sc.snr_centi_db / 100.0));
    else $display("foe at 10 dB: tracking after %0d clocks, limit %0d", taken, limit);
  endtask

  // Each test ends here, once its own checks are done. The scoreboard's findings are
  // collected and count as a failure, except where the foe test has changed channels.
  task automatic cfg_run();
    mon.mode = READY_RANDOM;
    sb.collect = 1;
    case (test_name)
      "eq_block_shift": cfg_block_shift_test();
      "tr_window_track": cfg_tr_window_track_test();
      "tr_window_scan": cfg_tr_window_scan_test();
      "mon_window_track": cfg_mon_window_track_test();
      "foe_snr_low": cfg_foe_snr_test();
      default: $fatal(1, "no configuration test %s", test_name);
    endcase
    if (test_name != "foe_snr_low" && sb.failures != 0)
      cfg_fail($sformatf("%0d scoreboard failures, the first: %s", sb.failures, sb.failure_text[0]));
    if (cfg_failures != 0) $fatal(1, "%0d failed checks, the first: %s", cfg_failures, cfg_first_failure);
    $display("TEST PASSED");
    $finish;
  endtask
