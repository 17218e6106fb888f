// Monitor test: EVM against a floating-point score, tap moments, counters, capture.
module tb_mon;
  import pdsp_pkg::*;

  parameter int LANES = 16;
  localparam int TAPS = 15;
  localparam int SYMBOLS = 2 * LANES;
  localparam int CAP_DEPTH = (4096 + LANES - 1) / LANES;
  localparam int MAX_CYCLES = 200000;
  localparam real PI = 3.14159265358979;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  mon_cfg_t cfg;
  logic eq_valid;
  eq_sample_t [LANES-1:0] eq_x, eq_y;
  tap_t [3:0][TAPS-1:0] taps;
  logic cpe_valid;
  cpe_sym_t [LANES-1:0] cpe_x, cpe_y;
  logic soft_valid;
  soft_sym_t [LANES-1:0] soft_x, soft_y;
  logic frame_valid;
  frame_sym_t [LANES-1:0] frame_x, frame_y;
  status_t status;
  logic cap_arm, cap_read;
  logic [12:0] cap_addr;
  mon_status_t mon;

  pdsp_mon #(
      .LANES(LANES),
      .TAPS (TAPS)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_eq_valid   (eq_valid),
      .i_eq_x       (eq_x),
      .i_eq_y       (eq_y),
      .i_taps       (taps),
      .i_cpe_valid  (cpe_valid),
      .i_cpe_x      (cpe_x),
      .i_cpe_y      (cpe_y),
      .i_soft_valid (soft_valid),
      .i_soft_x     (soft_x),
      .i_soft_y     (soft_y),
      .i_frame_valid(frame_valid),
      .i_frame_x    (frame_x),
      .i_frame_y    (frame_y),
      .i_status     (status),
      .i_cap_arm    (cap_arm),
      .i_cap_read   (cap_read),
      .i_cap_addr   (cap_addr),
      .o_status     (mon)
  );

  int cycle = 0;
  int failures = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: test stuck at cycle %0d", cycle);
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      failures++;
      $error("check failed: %s", what);
    end
  endtask

  // STIMULUS HELPERS
  // One cpe symbol at a constellation point with an angle error in angle units
  function automatic cpe_sym_t cpe_symbol(input int magnitude, input int error_units);
    cpe_sym_t symbol;
    int quadrant;
    int phase;
    quadrant = $urandom_range(3);
    phase = $urandom_range(255);
    symbol.phi = 8'(phase);
    symbol.psi = 10'(phase + 128 + 256 * quadrant + error_units);
    symbol.mag = 12'(magnitude);
    return symbol;
  endfunction

  // EVM
  task automatic run_evm(input int spread, output real measured, output real expected);
    real err_float, sig_float;
    int beats;
    beats = 1 << cfg.accum_shift;
    err_float = 0.0;
    sig_float = 0.0;
    // Settle the amplitude loop over a few windows, then score two windows
    for (int window = 0; window < 14; window++) begin
      for (int beat = 0; beat < beats; beat++) begin
        @(negedge clk);
        cpe_valid = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          cpe_x[lane] =
              cpe_symbol(1000 + $urandom_range(40) - 20, $urandom_range(2 * spread) - spread);
          cpe_y[lane] =
              cpe_symbol(1000 + $urandom_range(40) - 20, $urandom_range(2 * spread) - spread);
          if (window >= 12) begin
            for (int pol = 0; pol < 2; pol++) begin
              cpe_sym_t symbol;
              real angle, in_phase, quadrature;
              symbol = pol ? cpe_y[lane] : cpe_x[lane];
              angle = 2.0 * PI * real'($signed(8'(symbol.psi[7:0] - symbol.phi - 8'd128))) / 1024.0;
              in_phase = real'(symbol.mag) * $cos(angle);
              quadrature = real'(symbol.mag) * $sin(angle);
              sig_float += in_phase * in_phase + quadrature * quadrature;
              err_float += (in_phase - 1000.0) ** 2 + quadrature * quadrature;
            end
          end
        end
        // a bubble every third beat
        if (beat % 3 == 2) begin
          @(negedge clk);
          cpe_valid = 1'b0;
        end
      end
    end
    @(negedge clk);
    cpe_valid = 1'b0;
    repeat (20) @(posedge clk);
    measured = real'(mon.sig_power) / real'(mon.err_power);
    expected = sig_float / err_float;
  endtask

  // EVM ARITHMETIC
  // Bit-exact EVM registers from the monitor section's arithmetic, with the amplitude
  // update seen by the beats that arrive five clocks or more after its own beat, and the
  // window length read six clocks after the beat.
  localparam int AMP_UPDATE_DELAY = 5;
  localparam int WINDOW_DELAY = 6;
  localparam int REPORT_LATENCY = 3;  // clocks from the window end to the register
  localparam int AMP_SHIFT = $clog2(SYMBOLS) + 4;
  longint amplitude_model;
  longint err_acc_model, sig_acc_model;
  int window_beats_model;
  int clock_count;
  int update_clock[$];
  longint update_step[$];
  int beat_clock[$];
  longint beat_err[$], beat_sig[$];
  longint expected_err[$], expected_sig[$];
  int expected_clock[$];
  int evm_windows_checked;
  int evm_mismatches;
  logic [31:0] err_power_last, sig_power_last;

  function automatic longint report_of(input longint accumulator);
    longint shifted;
    shifted = accumulator >>> 16;
    return (shifted > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : shifted;
  endfunction

  always @(posedge clk) begin
    clock_count++;
    if (!rst_n) begin
      amplitude_model = 0;
      err_acc_model = 0;
      sig_acc_model = 0;
      window_beats_model = 0;
      update_clock.delete();
      update_step.delete();
      beat_clock.delete();
      beat_err.delete();
      beat_sig.delete();
      expected_clock.delete();
      expected_err.delete();
      expected_sig.delete();
    end else begin
      while (update_clock.size() > 0 && update_clock[0] <= clock_count) begin
        void'(update_clock.pop_front());
        amplitude_model += update_step.pop_front();
        if (amplitude_model < 0) amplitude_model = 0;
        if (amplitude_model > 65535) amplitude_model = 65535;
      end

      if (cpe_valid) begin
        longint error_sum, err_sum, sig_sum;
        error_sum = 0;
        err_sum   = 0;
        sig_sum   = 0;
        for (int index = 0; index < SYMBOLS; index++) begin
          cpe_sym_t symbol;
          int delta, cosine, sine;
          longint in_phase, quadrature, error;
          symbol = (index < LANES) ? cpe_x[index] : cpe_y[index-LANES];
          delta = int'($signed(8'(symbol.psi[7:0] - symbol.phi - 8'd128)));
          cosine = int'(
              $floor(255.0 * $cos(2.0 * PI * real'((delta < 0) ? -delta : delta) / 1024.0) + 0.5));
          sine = int'(
              $floor(255.0 * $sin(2.0 * PI * real'((delta < 0) ? -delta : delta) / 1024.0) + 0.5));
          in_phase = (longint'(symbol.mag) * cosine) >>> 4;
          quadrature = (longint'(symbol.mag) * sine) >>> 4;
          if (delta < 0) quadrature = -quadrature;
          error = in_phase - amplitude_model;
          error_sum += error;
          err_sum += ((error * error + quadrature * quadrature) >>> 8) & 64'hFF_FFFF;
          sig_sum += ((in_phase * in_phase + quadrature * quadrature) >>> 8) & 64'hFF_FFFF;
        end
        update_clock.push_back(clock_count + AMP_UPDATE_DELAY);
        update_step.push_back(error_sum >>> AMP_SHIFT);
        beat_clock.push_back(clock_count + WINDOW_DELAY);
        beat_err.push_back(err_sum);
        beat_sig.push_back(sig_sum);
      end

      // window end, with the length in force when the beat's sums arrive
      while (beat_clock.size() > 0 && beat_clock[0] <= clock_count) begin
        void'(beat_clock.pop_front());
        err_acc_model += beat_err.pop_front();
        sig_acc_model += beat_sig.pop_front();
        window_beats_model++;
        if (window_beats_model >= (1 << cfg.accum_shift)) begin
          expected_err.push_back(report_of(err_acc_model));
          expected_sig.push_back(report_of(sig_acc_model));
          expected_clock.push_back(clock_count);
          err_acc_model = 0;
          sig_acc_model = 0;
          window_beats_model = 0;
        end
      end

      // Each window of the model must show in the registers within the latency, and the
      // registers may not change otherwise. Short windows can repeat a value, so a
      // report is matched by value rather than by a change.
      begin
        bit matched, changed;
        matched = 1'b0;
        changed = mon.err_power != err_power_last || mon.sig_power != sig_power_last;
        if (expected_clock.size() > 0 && clock_count > expected_clock[0]) begin
          if (longint'(mon.err_power) == expected_err[0] &&
              longint'(mon.sig_power) == expected_sig[0]) begin
            matched = 1'b1;
            evm_windows_checked++;
          end else if (clock_count - expected_clock[0] >= REPORT_LATENCY) begin
            evm_mismatches++;
            if (evm_mismatches <= 5)
              $error(
                  "EVM window ended at clock %0d: err_power %0d sig_power %0d, expected %0d and %0d",
                  expected_clock[0],
                  mon.err_power,
                  mon.sig_power,
                  expected_err[0],
                  expected_sig[0]
              );
            matched = 1'b1;
          end
          if (matched) begin
            void'(expected_clock.pop_front());
            void'(expected_err.pop_front());
            void'(expected_sig.pop_front());
          end
        end
        if (changed && !matched) begin
          evm_mismatches++;
          if (evm_mismatches <= 5)
            $error("EVM registers changed at clock %0d with no window ended", clock_count);
        end
      end
    end
    err_power_last = rst_n ? mon.err_power : '0;
    sig_power_last = rst_n ? mon.sig_power : '0;
  end

  // Windows shortened and lengthened while beats arrive, as a commit of MON_CTRL does
  task automatic check_window_change();
    int checked_before, windows;
    checked_before  = evm_windows_checked;
    cfg.accum_shift = 5'd7;
    for (int beat = 0; beat < 500; beat++) begin
      @(negedge clk);
      if (beat == 200) cfg.accum_shift = 5'd4;
      if (beat == 350) cfg.accum_shift = 5'd6;
      cpe_valid = (beat % 4 != 3);
      for (int lane = 0; lane < LANES; lane++) begin
        cpe_x[lane] = cpe_symbol(1000 + $urandom_range(40) - 20, $urandom_range(80) - 40);
        cpe_y[lane] = cpe_symbol(1000 + $urandom_range(40) - 20, $urandom_range(80) - 40);
      end
    end
    @(negedge clk);
    cpe_valid = 1'b0;
    repeat (20) @(negedge clk);
    windows = evm_windows_checked - checked_before;
    $display("window change: %0d windows reported", windows);
    // 150 valid beats at 128, then 112 at 16 starting from a count of 22, then 113 at 64
    check(windows >= 9, $sformatf("window change: %0d windows, expected at least 9", windows));
    check(expected_clock.size() == 0, "every window after the change reported");
  endtask

  // TAP MOMENTS
  // Registers of one sweep of taps, from the monitor section's arithmetic
  localparam int SWEEP = 4 * TAPS;
  typedef tap_t sweep_t[SWEEP];
  typedef struct {
    longint cd_num;
    longint cd_den;
    longint dgd_num;
    longint dgd_den;
  } moments_t;

  function automatic longint narrow_model(input longint value);
    longint shifted;
    shifted = value >>> 16;
    if (shifted > 64'sh7FFF_FFFF) return 64'sh7FFF_FFFF;
    if (shifted < -64'sh8000_0000) return -64'sh8000_0000;
    return shifted;
  endfunction

  function automatic moments_t moments_of(input sweep_t sweep);
    moments_t result;
    longint energy, second, delay, level;
    energy = 0;
    second = 0;
    delay  = 0;
    level  = 0;
    for (int filter = 0; filter < 4; filter++) begin
      longint sum_re, sum_im, ramp_re, ramp_im;
      sum_re  = 0;
      sum_im  = 0;
      ramp_re = 0;
      ramp_im = 0;
      for (int n = 0; n < TAPS; n++) begin
        longint re, im;
        int offset;
        re = longint'($signed(sweep[filter*TAPS+n].re));
        im = longint'($signed(sweep[filter*TAPS+n].im));
        offset = n - (TAPS - 1) / 2;
        energy += re * re + im * im;
        second += offset * offset * (re * re + im * im);
        sum_re += re;
        sum_im += im;
        ramp_re += offset * re;
        ramp_im += offset * im;
      end
      if (filter < 2) delay += ramp_re * sum_re + ramp_im * sum_im;
      else delay -= ramp_re * sum_re + ramp_im * sum_im;
      level += sum_re * sum_re + sum_im * sum_im;
    end
    result.cd_num  = narrow_model(second);
    result.cd_den  = narrow_model(energy);
    result.dgd_num = narrow_model(delay);
    result.dgd_den = narrow_model(level);
    return result;
  endfunction

  function automatic bit moments_match(input moments_t want);
    return longint'(mon.cd_num) == want.cd_num && longint'(mon.cd_den) == want.cd_den &&
        longint'($signed(mon.dgd_num)) == want.dgd_num && longint'(mon.dgd_den) == want.dgd_den;
  endfunction

  function automatic sweep_t sweep_of_taps();
    sweep_t sweep;
    for (int k = 0; k < SWEEP; k++) sweep[k] = taps[k/TAPS][k%TAPS];
    return sweep;
  endfunction

  task automatic check_moments();
    moments_t want;
    for (int filter = 0; filter < 4; filter++) begin
      for (int n = 0; n < TAPS; n++) begin
        taps[filter][n].re = 16'($urandom_range(20000) - 10000);
        taps[filter][n].im = 16'($urandom_range(20000) - 10000);
      end
    end
    want = moments_of(sweep_of_taps());
    repeat (3 * SWEEP) @(posedge clk);
    check(moments_match(want), $sformatf(
          "moments %0d %0d %0d %0d, expected %0d %0d %0d %0d",
          mon.cd_num,
          mon.cd_den,
          $signed(
              mon.dgd_num
          ),
          mon.dgd_den,
          want.cd_num,
          want.cd_den,
          want.dgd_num,
          want.dgd_den
          ));
  endtask

  // Taps that change every clock. Each report must hold the moments of one sweep that
  // reads XX tap 0 first and YY tap TAPS-1 last on consecutive clocks, at one latency
  // for every report.
  localparam int HISTORY = 256;
  localparam int LATENCIES = 16;
  tap_t tap_history[HISTORY][SWEEP];
  int history_clock;

  always @(posedge clk) begin
    history_clock++;
    for (int k = 0; k < SWEEP; k++) tap_history[history_clock%HISTORY][k] = taps[k/TAPS][k%TAPS];
  end

  function automatic sweep_t sweep_at(input int last_clock);
    sweep_t sweep;
    for (int k = 0; k < SWEEP; k++) sweep[k] = tap_history[(last_clock-SWEEP+1+k)%HISTORY][k];
    return sweep;
  endfunction

  task automatic check_moments_moving();
    bit latency_ok[LATENCIES];
    int reports;
    int latency;
    logic [31:0] cd_num_last;
    foreach (latency_ok[d]) latency_ok[d] = 1'b1;
    reports = 0;
    cd_num_last = mon.cd_num;
    for (int step = 0; step < 12 * SWEEP; step++) begin
      @(negedge clk);
      taps[$urandom_range(3)][$urandom_range(TAPS-1)] =
          tap_t'({16'($urandom_range(20000) - 10000), 16'($urandom_range(20000) - 10000)});
      if (mon.cd_num != cd_num_last && step > 3 * SWEEP) begin
        reports++;
        for (int d = 0; d < LATENCIES; d++) begin
          if (!moments_match(moments_of(sweep_at(history_clock - d)))) latency_ok[d] = 1'b0;
        end
      end
      cd_num_last = mon.cd_num;
    end
    latency = -1;
    foreach (latency_ok[d]) if (latency_ok[d] && latency < 0) latency = d;
    $display("moving taps: %0d reports, sweep latency %0d clocks", reports, latency);
    check(
        reports >= 8 && latency >= 0, $sformatf(
        "moving taps: %0d reports, no latency of 0 to %0d matches every one", reports, LATENCIES - 1
        ));
  endtask

  // DGD FIGURE
  // Equalizer taps of channels with a known DGD come from dgd_taps.py. The figure must
  // read n * tau / T plus the skew within the monitor section's 0.15 symbols.
  localparam real DGD_BOUND = 0.15;

  task automatic check_dgd_figure();
    int rc, fd, cases;
    string name;
    real expected, figure;
    moments_t want;
    rc = $system("python3 \"$root/dv/unit/mon/dgd_taps.py\" dgd_cases.txt");
    if (rc != 0) $fatal(1, "dgd_taps.py failed (%0d)", rc);
    fd = $fopen("dgd_cases.txt", "r");
    if (fd == 0) $fatal(1, "no dgd_cases.txt");
    cases = 0;
    while ($fscanf(
        fd, " case %s %f", name, expected
    ) == 2) begin
      for (int k = 0; k < SWEEP; k++) begin
        int re, im;
        if ($fscanf(fd, " %d %d", re, im) != 2) $fatal(1, "short tap list in case %s", name);
        taps[k/TAPS][k%TAPS] = tap_t'({16'(re), 16'(im)});
      end
      want = moments_of(sweep_of_taps());
      repeat (3 * SWEEP) @(negedge clk);
      figure = real'($signed(mon.dgd_num)) / real'(mon.dgd_den);
      $display("DGD case %s: figure %0.3f, channel %0.3f", name, figure, expected);
      check(figure >= expected - DGD_BOUND && figure <= expected + DGD_BOUND, $sformatf(
            "DGD case %s: figure %0.3f, channel %0.3f", name, figure, expected));
      check(moments_match(want), $sformatf(
            "DGD case %s: dgd_num %0d dgd_den %0d, expected %0d %0d",
            name,
            $signed(
                mon.dgd_num
            ),
            mon.dgd_den,
            want.dgd_num,
            want.dgd_den
            ));
      cases++;
    end
    $fclose(fd);
    check(cases == 7, $sformatf("DGD cases read: %0d of 7", cases));
  endtask

  // CAPTURE
  eq_sample_t expected_x[CAP_DEPTH][LANES];
  eq_sample_t expected_y[CAP_DEPTH][LANES];

  task automatic check_capture();
    cfg.tap_point = 2'd0;
    cfg.trigger   = 2'd0;
    @(negedge clk);
    eq_valid = 1'b0;
    cap_arm  = 1'b1;
    @(negedge clk);
    cap_arm = 1'b0;
    repeat (3) @(negedge clk);
    for (int beat = 0; beat < CAP_DEPTH + 5; beat++) begin
      eq_valid = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        eq_x[lane] = eq_sample_t'($urandom);
        eq_y[lane] = eq_sample_t'($urandom);
        if (beat < CAP_DEPTH) begin
          expected_x[beat][lane] = eq_x[lane];
          expected_y[beat][lane] = eq_y[lane];
        end
      end
      @(negedge clk);
      if (beat % 5 == 4) begin
        eq_valid = 1'b0;
        @(negedge clk);
      end
    end
    eq_valid = 1'b0;
    repeat (3) @(negedge clk);
    check(mon.cap_done, "capture done");
    for (int index = 0; index < 4096; index++) begin
      for (int pol = 0; pol < 2; pol++) begin
        eq_sample_t sample;
        logic [19:0] want;
        sample = pol ? expected_y[index/LANES][index%LANES] : expected_x[index/LANES][index%LANES];
        want = {sample.re[EQ_W-1-:10], sample.im[EQ_W-1-:10]};
        cap_addr = {1'(pol), 12'(index)};
        cap_read = 1'b1;
        @(negedge clk);
        cap_read = 1'b0;
        check(mon.cap_data == {12'd0, want}, $sformatf(
              "capture pol %0d index %0d: %h, expected %h", pol, index, mon.cap_data[19:0], want));
      end
    end
  endtask

  // COUNTERS
  task automatic check_counters();
    int erased_expected;
    erased_expected = 0;
    for (int beat = 0; beat < 50; beat++) begin
      @(negedge clk);
      frame_valid = 1'b1;
      status.frame.slip = 2'($urandom_range(3));
      for (int lane = 0; lane < LANES; lane++) begin
        frame_x[lane] = frame_sym_t'($urandom);
        frame_y[lane] = frame_sym_t'($urandom);
        erased_expected += (frame_x[lane].erase && frame_x[lane].keep) +
            (frame_y[lane].erase && frame_y[lane].keep);
      end
    end
    @(negedge clk);
    frame_valid = 1'b0;
    status.frame.slip = '0;
    repeat (10) @(negedge clk);
    check(mon.erased == 32'(erased_expected), $sformatf(
          "erased %0d, expected %0d", mon.erased, erased_expected));
  endtask

  int slips_seen[2];
  always @(posedge clk) begin
    if (rst_n) for (int pol = 0; pol < 2; pol++) slips_seen[pol] += int'(status.frame.slip[pol]);
  end

  // TEST
  initial begin
    real measured, expected;
    string test_name;
    cfg = '0;
    cfg.accum_shift = 5'd4;
    eq_valid = 1'b0;
    cpe_valid = 1'b0;
    soft_valid = 1'b0;
    frame_valid = 1'b0;
    eq_x = '0;
    eq_y = '0;
    cpe_x = '0;
    cpe_y = '0;
    soft_x = '0;
    soft_y = '0;
    frame_x = '0;
    frame_y = '0;
    taps = '0;
    status = '0;
    cap_arm = 1'b0;
    cap_read = 1'b0;
    cap_addr = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    foreach (slips_seen[pol]) slips_seen[pol] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";

    if (test_name inside {"all", "evm"}) begin
      for (int spread = 8; spread <= 40; spread += 16) begin
        run_evm(spread, measured, expected);
        $display("EVM spread %0d: measured %f, float %f", spread, measured, expected);
        check(measured > expected * 0.9 && measured < expected * 1.1, $sformatf(
              "EVM ratio %f within 10%% of %f", measured, expected));
      end
    end
    if (test_name inside {"all", "window"}) check_window_change();
    if (test_name inside {"all", "evm", "window"}) begin
      check(evm_windows_checked > 0 && evm_mismatches == 0, $sformatf(
            "EVM registers exact in %0d of %0d windows",
            evm_windows_checked - evm_mismatches,
            evm_windows_checked
            ));
    end

    if (test_name inside {"all", "dgd"}) check_dgd_figure();
    if (test_name == "all") begin
      check_moments();
      check_moments_moving();
      check_capture();
      check_counters();
      for (int pol = 0; pol < 2; pol++) begin
        check(int'(mon.slips[pol]) == slips_seen[pol], $sformatf(
              "slips pol %0d: %0d, expected %0d", pol, mon.slips[pol], slips_seen[pol]));
      end
    end

    // Reset in mid-capture clears the counters and the capture state
    cap_arm = 1'b1;
    @(negedge clk);
    cap_arm  = 1'b0;
    eq_valid = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    eq_valid = 1'b0;
    @(negedge clk);
    check(!mon.cap_done && mon.erased == 0 && mon.slips == '0, "state cleared by reset");

    if (failures == 0) $display("TEST PASSED");
    else $fatal(1, "%0d checks failed", failures);
    $finish;
  end

endmodule
