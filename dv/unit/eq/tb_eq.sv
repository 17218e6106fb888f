// Equalizer unit test against a bit-true filter check, the block rule and a float model.
module tb_eq;
  import pdsp_pkg::*;

  parameter int LANES = 16;
  localparam int TAPS = 15;
  localparam int SAMPLES = 2 * LANES;
  localparam int FB_DELAY = 20;
  localparam int FILTER_LATENCY = 6;
  localparam int UPDATE_BUDGET = 32;
  localparam int DD_SETTLE = 150;  // clocks for a mode change to show in the status
  localparam int RECOVER_POWER = 32768;  // err_power of a block not yet recovered
  localparam int MOVE_STEPS[4] = '{1, -1, 2, -2};
  localparam int MOVE_TIME = 64;  // clocks from a moved input to the first tap move
  localparam int RECOVER_TIME = 160;  // clocks from a moved input to the last high block
  localparam int BLOCK_SHIFT_MAX = 4;  // longer blocks are cut to this

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  eq_cfg_t cfg;
  logic restart;
  logic dd;
  logic freeze;
  logic pol_same;
  logic in_valid;
  sample_t [SAMPLES-1:0] in_x;
  sample_t [SAMPLES-1:0] in_y;
  logic out_valid;
  tag_t out_tag;
  eq_sample_t [LANES-1:0] out_x;
  eq_sample_t [LANES-1:0] out_y;
  logic fb_valid;
  tag_t fb_tag;
  fb_sym_t [LANES-1:0] fb_x;
  fb_sym_t [LANES-1:0] fb_y;
  tap_t [3:0][TAPS-1:0] taps;
  eq_status_t status;
  move_t in_move;
  move_t out_move;

  always #1 clk = ~clk;

  pdsp_eq #(
      .LANES(LANES),
      .TAPS (TAPS)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_cfg     (cfg),
      .i_restart (restart),
      .i_dd      (dd),
      .i_freeze  (freeze),
      .i_pol_same(pol_same),
      .i_valid   (in_valid),
      .i_x       (in_x),
      .i_y       (in_y),
      .i_move    (in_move),
      .o_valid   (out_valid),
      .o_tag     (out_tag),
      .o_move    (out_move),
      .o_x       (out_x),
      .o_y       (out_y),
      .i_fb_valid(fb_valid),
      .i_fb_tag  (fb_tag),
      .i_fb_x    (fb_x),
      .i_fb_y    (fb_y),
      .o_taps    (taps),
      .o_status  (status)
  );

  // CASE
  string case_name;
  string model_cmd;
  int errors = 0;
  int beats;
  int event_count;
  int event_beat[$];
  string event_kind[$];
  int event_value[$];
  int input_re[2][$];
  int input_im[2][$];

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic load_case();
    int fd;
    int lanes;
    int code;
    int values[10];
    fd = $fopen({case_name, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "case.txt missing");
    code = $fscanf(fd, "%d %d %d %d", lanes, beats, event_count, dd_rearm);
    if (code != 4 || lanes != LANES) $fatal(1, "case.txt: bad header or lane count %0d", lanes);
    for (int i = 0; i < 10; i++) begin
      code = $fscanf(fd, "%d", values[i]);
      if (code != 1) $fatal(1, "case.txt: bad configuration");
    end
    cfg.mu_cma_shift = 5'(values[0]);
    cfg.mu_dd_shift = 5'(values[1]);
    cfg.block_shift = 4'(values[2]);
    cfg.leak_shift = 5'(values[3]);
    cfg.cma_radius = 16'(values[4]);
    cfg.tap_limit = 16'(values[5]);
    cfg.err_limit = 16'(values[6]);
    cfg.div_blocks = 4'(values[7]);
    cfg.sing_thresh = 16'(values[8]);
    cfg.cma_blocks = 4'(values[9]);
    event_beat.delete();
    event_kind.delete();
    event_value.delete();
    for (int i = 0; i < event_count; i++) begin
      int beat;
      int value;
      string kind;
      code = $fscanf(fd, "%d %s %d", beat, kind, value);
      if (code != 3) $fatal(1, "case.txt: bad event line");
      event_beat.push_back(beat);
      event_kind.push_back(kind);
      event_value.push_back(value);
    end
    $fclose(fd);

    for (int pol = 0; pol < 2; pol++) begin
      input_re[pol].delete();
      input_im[pol].delete();
    end
    fd = $fopen({case_name, "/input.txt"}, "r");
    if (fd == 0) $fatal(1, "input.txt missing");
    for (int i = 0; i < beats * SAMPLES; i++) begin
      int xr, xi, yr, yi;
      code = $fscanf(fd, "%d %d %d %d", xr, xi, yr, yi);
      if (code != 4) $fatal(1, "input.txt: short at sample %0d", i);
      input_re[0].push_back(xr);
      input_im[0].push_back(xi);
      input_re[1].push_back(yr);
      input_im[1].push_back(yi);
    end
    $fclose(fd);
  endtask

  // FILTER REFERENCE
  // Samples the DUT has seen since its last reset, led by TAPS-1 zeros.
  int seen_re[2][$];
  int seen_im[2][$];

  typedef struct {
    int   cycle;
    int   base;
    int   beat;
    tag_t tag;
  } pending_t;

  typedef struct {
    int cycle;
    int beat;
    tag_t tag;
    eq_sample_t x[LANES];
    eq_sample_t y[LANES];
  } expect_t;

  pending_t pending_q[$];
  expect_t  expect_q [$];

  function automatic logic signed [EQ_W-1:0] scale(input longint acc);
    longint rounded;
    rounded = (acc + 2048) >>> 12;
    if (rounded > 2047) return 12'sd2047;
    if (rounded < -2048) return -12'sd2048;
    return EQ_W'(rounded);
  endfunction

  function automatic expect_t filter(input pending_t beat);
    expect_t result;
    result.cycle = beat.cycle + FILTER_LATENCY;
    result.beat  = beat.beat;
    result.tag   = beat.tag;
    for (int l = 0; l < LANES; l++) begin
      for (int pol = 0; pol < 2; pol++) begin
        longint acc_re = 0;
        longint acc_im = 0;
        for (int n = 0; n < TAPS; n++) begin
          for (int in_pol = 0; in_pol < 2; in_pol++) begin
            int index = beat.base + 2 * l + 1 - n;
            longint sr = seen_re[in_pol][index];
            longint si = seen_im[in_pol][index];
            longint wr = taps[2*pol+in_pol][n].re;
            longint wi = taps[2*pol+in_pol][n].im;
            acc_re += wr * sr - wi * si;
            acc_im += wr * si + wi * sr;
          end
        end
        if (pol == 0) begin
          result.x[l].re = scale(acc_re);
          result.x[l].im = scale(acc_im);
        end else begin
          result.y[l].re = scale(acc_re);
          result.y[l].im = scale(acc_im);
        end
      end
    end
    return result;
  endfunction

  // FEEDBACK MODEL
  // Ideal carrier: theta 0 and the hard decision of the output, returned 20 clocks after
  // the next valid output beat. Corruption replaces theta by a random angle.
  typedef struct {
    int due;
    tag_t tag;
    int out_cycle;
    fb_sym_t x[LANES];
    fb_sym_t y[LANES];
  } feedback_t;

  feedback_t fb_q[$];
  feedback_t fb_held;
  bit fb_held_valid;
  bit fb_corrupt;

  function automatic fb_sym_t decide(input eq_sample_t y);
    fb_sym_t result;
    result.dec   = {y.im < 0, y.re < 0};
    result.theta = fb_corrupt ? angle_t'($urandom) : '0;
    return result;
  endfunction

  // LOGS FOR THE BLOCK RULE
  int cycle = 0;
  int max_cycles;
  bit log_rst[$];
  bit log_restart[$];
  bit log_freeze[$];
  bit log_in_valid[$];
  tag_t log_next_tag[$];
  bit log_fb_valid[$];
  tag_t log_fb_tag[$];
  int log_fb_out_cycle[$];
  bit log_taps_changed[$];
  bit log_diverged[$];
  bit log_singular[$];
  bit log_move[$];
  int log_block_shift[$];
  tap_t [3:0][TAPS-1:0] taps_last;

  // STIMULUS STATE
  int beat_index = 0;
  int event_index = 0;
  int reset_left = 0;
  bit last_bubble = 1'b0;
  bit prev_rst = 1'b1;
  int dd_low_for = 0;
  bit verbose = 1'b0;
  int fb_sent = 0;
  int leak_energy;
  bit start_request = 1'b0;
  bit running = 1'b0;
  int dd_rearm;
  int dd_rearm_beat = -1;
  int driven_beat = 0;
  tag_t next_tag = '0;
  int singular_pulses[$];
  int diverged_pulses[$];
  int dd_rise_cycle = -1;
  int dd_fall_cycle = -1;
  int pol_same_cycle = -1;
  int tap_limit_cycle[$];
  int fb_corrupt_on = -1;
  int fb_corrupt_off = -1;
  int fd_out;
  int move_pulses[$];
  bit move_seen;
  tap_t [3:0][TAPS-1:0] taps_history[4];  // taps of the clocks before the last one, newest first
  bit move_first;  // the next move starts a cycle of trials
  int jump_cycles[$];
  int high_cycles[$];

  function automatic bit centre_spike();
    for (int f = 0; f < 4; f++) begin
      for (int n = 0; n < TAPS; n++) begin
        int want_re = ((f == FILTER_XX || f == FILTER_YY) && n == TAPS / 2) ? 16384 : 0;
        if (taps[f][n].re != 16'(want_re) || taps[f][n].im != '0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A move shifts every filter by whole taps. The first of a cycle goes towards the side
  // with less tap weight, by one position, as the taps were three clocks before it.
  task automatic check_move();
    int balance = 0;
    int found = 0;
    tap_t [3:0][TAPS-1:0] seen;
    seen = taps_history[2];
    for (int f = 0; f < 4; f++) begin
      for (int n = 0; n < TAPS; n++) begin
        int size = (seen[f][n].re < 0 ? -int'(seen[f][n].re) : int'(seen[f][n].re)) +
            (seen[f][n].im < 0 ? -int'(seen[f][n].im) : int'(seen[f][n].im));
        if (n > TAPS / 2) balance += size;
        if (n < TAPS / 2) balance -= size;
      end
    end
    foreach (MOVE_STEPS[k]) begin
      bit same = 1'b1;
      for (int f = 0; f < 4; f++) begin
        for (int n = 0; n < TAPS; n++) begin
          int   from = n - MOVE_STEPS[k];
          tap_t want = (from >= 0 && from < TAPS) ? taps_last[f][from] : '0;
          if (taps[f][n] != want) same = 1'b0;
        end
      end
      if (same) found = MOVE_STEPS[k];
    end
    if (found == 0) fail($sformatf("cycle %0d: taps after a move are not the taps shifted", cycle));
    else if (move_first && found != (balance <= 0 ? 1 : -1))
      fail($sformatf("cycle %0d: first move by %0d with tap balance %0d", cycle, found, balance));
    move_first = 1'b0;
  endtask

  function automatic bit near(input int a, input int b);
    return a - b >= -1 && a - b <= 1;
  endfunction

  // Y re-seeded from X. The DUT works on 24-bit taps, so the 16-bit view may differ by 1.
  function automatic bit conj_reversed();
    for (int n = 0; n < TAPS; n++) begin
      int m = TAPS - 1 - n;
      bit ok = near(taps[FILTER_YY][n].re, taps[FILTER_XX][m].re);
      ok &= near(taps[FILTER_YY][n].im, -taps[FILTER_XX][m].im);
      ok &= near(taps[FILTER_YX][n].re, -taps[FILTER_XY][m].re);
      ok &= near(taps[FILTER_YX][n].im, taps[FILTER_XY][m].im);
      if (!ok) begin
        $display("tap %0d: yy %h xx %h yx %h xy %h", n, taps[FILTER_YY][n], taps[FILTER_XX][m],
                 taps[FILTER_YX][n], taps[FILTER_XY][m]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic apply_events();
    while (event_index < event_beat.size() && event_beat[event_index] == beat_index) begin
      string kind = event_kind[event_index];
      int value = event_value[event_index];
      case (kind)
        "dd": begin
          dd = value != 0;
          if (value != 0) dd_rise_cycle = cycle;
          else dd_fall_cycle = cycle;
        end
        "freeze":  freeze = value != 0;
        "restart": restart = 1'b1;
        "pol_same": begin
          pol_same = 1'b1;
          pol_same_cycle = cycle;
        end
        "reset":   reset_left = value;
        "fb_corrupt": begin
          fb_corrupt = value != 0;
          if (value != 0) fb_corrupt_on = cycle;
          else fb_corrupt_off = cycle;
        end
        "tap_limit": begin
          cfg.tap_limit = 16'(value);
          tap_limit_cycle.push_back(cycle);
        end
        "leak": begin
          cfg.leak_shift = 5'(value);
          leak_energy = int'(status.tap_energy);
        end
        "move", "shift": begin
          jump_cycles.push_back(cycle);
          move_first = 1'b1;
        end
        "block":   cfg.block_shift = 4'(value);
        "mu": begin
          cfg.mu_cma_shift = 5'(value);
          cfg.mu_dd_shift  = 5'(value);
        end
        default:   $fatal(1, "unknown event %s", kind);
      endcase
      event_index++;
    end
  endtask

  // RE-CENTRE MARKS
  // With +marks=K every K-th valid beat carries a mark on a random lane. Its symbol is the
  // first whose centre input sample is the marked one or later, counted from reset.
  typedef struct {
    int beat;
    int lane;
    int symbols;
  } mark_t;

  int marks_every;
  mark_t mark_q[$];
  int out_count;
  int marks_seen;

  task automatic check_mark(int index);
    mark_t want;
    bit expected;
    expected = mark_q.size() > 0 && mark_q[0].beat == index;
    if (expected) want = mark_q.pop_front();
    if (out_move.valid !== expected) begin
      fail($sformatf(
           "cycle %0d: output beat %0d mark %0b, expected %0b",
           cycle,
           index,
           out_move.valid,
           expected
           ));
    end else if (expected && (int'(out_move.lane) != want.lane ||
                              int'(out_move.symbols) != want.symbols)) begin
      fail($sformatf(
           "cycle %0d: mark on lane %0d with %0d symbols, expected lane %0d with %0d",
           cycle,
           int'(out_move.lane),
           int'(out_move.symbols),
           want.lane,
           want.symbols
           ));
    end else if (expected) begin
      marks_seen++;
    end
  endtask

  task automatic clear_model();
    mark_q.delete();
    out_count = 0;
    pending_q.delete();
    expect_q.delete();
    fb_q.delete();
    fb_held_valid = 1'b0;
    next_tag = '0;
    for (int pol = 0; pol < 2; pol++) begin
      seen_re[pol].delete();
      seen_im[pol].delete();
      for (int i = 0; i < TAPS - 1; i++) begin
        seen_re[pol].push_back(0);
        seen_im[pol].push_back(0);
      end
    end
  endtask

  // Outputs of cycle c are read at its falling edge, and the inputs of cycle c are
  // driven there, to be sampled at the rising edge that ends it.
  always @(negedge clk) begin
    bit changed;

    if (start_request) begin
      start_request = 1'b0;
      running = 1'b1;
      cycle = 0;
      beat_index = 0;
      event_index = 0;
      reset_left = 4;
      last_bubble = 1'b0;
      restart = 1'b0;
      dd = 1'b0;
      freeze = 1'b0;
      pol_same = 1'b0;
      fb_corrupt = 1'b0;
      fb_sent = 0;
      dd_low_for = 0;
      dd_rise_cycle = -1;
      dd_fall_cycle = -1;
      dd_rearm_beat = -1;
      pol_same_cycle = -1;
      fb_corrupt_on = -1;
      fb_corrupt_off = -1;
      tap_limit_cycle.delete();
      singular_pulses.delete();
      move_pulses.delete();
      move_seen  = 1'b0;
      move_first = 1'b0;
      jump_cycles.delete();
      high_cycles.delete();
      diverged_pulses.delete();
      log_rst.delete();
      log_restart.delete();
      log_freeze.delete();
      log_in_valid.delete();
      log_next_tag.delete();
      log_fb_valid.delete();
      log_fb_tag.delete();
      log_fb_out_cycle.delete();
      log_taps_changed.delete();
      log_diverged.delete();
      log_singular.delete();
      log_move.delete();
      log_block_shift.delete();
    end

    if (running && cycle >= max_cycles) $fatal(1, "cycle watchdog at %0d clocks", cycle);

    // STATUS AND TAPS
    changed = taps != taps_last;
    if (move_seen) check_move();
    move_seen = dut.u_adapt.u_rules.move;
    taps_history[3] = taps_history[2];
    taps_history[2] = taps_history[1];
    taps_history[1] = taps_history[0];
    taps_history[0] = taps_last;
    taps_last = taps;
    log_taps_changed.push_back(changed);
    log_diverged.push_back(status.diverged);
    log_singular.push_back(status.singular);
    // A tap move has no status pulse, so the rule's own signal is read.
    log_move.push_back(dut.u_adapt.u_rules.move);
    if (dut.u_adapt.u_rules.move) move_pulses.push_back(cycle);
    if (dut.u_adapt.check_valid && int'(dut.u_adapt.err_power) > RECOVER_POWER)
      high_cycles.push_back(cycle);
    if (status.diverged) begin
      diverged_pulses.push_back(cycle);
      if (dd_rearm > 0) begin
        dd = 1'b0;
        dd_rearm_beat = beat_index + dd_rearm;
      end
      if (!centre_spike())
        fail($sformatf("cycle %0d: taps not centre spike after divergence", cycle));
      if (status.dd) fail($sformatf("cycle %0d: still in DD after divergence", cycle));
    end
    if (status.singular) begin
      singular_pulses.push_back(cycle);
      if (!conj_reversed()) fail($sformatf("cycle %0d: Y taps not conjugate-reversed X", cycle));
    end
    if (dd) dd_low_for = 0;
    else dd_low_for++;
    if (status.dd && dd_low_for > DD_SETTLE) fail($sformatf("cycle %0d: DD without i_dd", cycle));
    if (dd_rise_cycle >= 0 && cycle == dd_rise_cycle + DD_SETTLE && !status.dd) begin
      fail($sformatf("cycle %0d: DD not taken %0d clocks after i_dd", cycle, DD_SETTLE));
    end

    if (verbose && cycle % 100 == 0) begin
      $display(
          "cycle %0d beat %0d: dd %0d converged %0d energy %0d error %0d re-seeds %0d %0d fb %0d",
          cycle, beat_index, status.dd, status.converged, status.tap_energy, status.err_power,
          singular_pulses.size(), diverged_pulses.size(), fb_sent);
    end

    // RESET VALUES
    if (!rst_n) begin
      if (out_valid) fail($sformatf("cycle %0d: output valid in reset", cycle));
      if (!centre_spike()) fail($sformatf("cycle %0d: taps in reset", cycle));
      if (status != '0) fail($sformatf("cycle %0d: status in reset %h", cycle, status));
    end

    // FILTER
    if (rst_n && pending_q.size() > 0 && pending_q[0].cycle == cycle - 1) begin
      expect_q.push_back(filter(pending_q.pop_front()));
    end

    if (rst_n && !out_valid && out_move.valid)
      fail($sformatf("cycle %0d: mark without a beat", cycle));
    if (rst_n && out_valid) begin
      expect_t   want;
      feedback_t item;
      check_mark(out_count);
      out_count++;
      if (expect_q.size() == 0) begin
        fail($sformatf("cycle %0d: unexpected output beat", cycle));
      end else begin
        want = expect_q.pop_front();
        if (want.cycle != cycle) fail($sformatf("cycle %0d: output due at %0d", cycle, want.cycle));
        if (want.tag != out_tag)
          fail($sformatf("cycle %0d: tag %0d, want %0d", cycle, out_tag, want.tag));
        for (int l = 0; l < LANES; l++) begin
          if (out_x[l] != want.x[l] || out_y[l] != want.y[l]) begin
            fail($sformatf(
                 "cycle %0d lane %0d: out %h %h, filter %h %h",
                 cycle,
                 l,
                 out_x[l],
                 out_y[l],
                 want.x[l],
                 want.y[l]
                 ));
            break;
          end
        end
      end
      for (int l = 0; l < LANES; l++) begin
        automatic int xr = int'(out_x[l].re);
        automatic int xi = int'(out_x[l].im);
        automatic int yr = int'(out_y[l].re);
        automatic int yi = int'(out_y[l].im);
        $fdisplay(fd_out, "%0d %0d %0d %0d %0d", want.beat * LANES + l, xr, xi, yr, yi);
      end

      // feedback of the previous beat is due now that this one has left
      item.tag = out_tag;
      item.out_cycle = cycle;
      for (int l = 0; l < LANES; l++) begin
        item.x[l] = decide(out_x[l]);
        item.y[l] = decide(out_y[l]);
      end
      if (fb_held_valid) begin
        fb_held.due = cycle + FB_DELAY;
        fb_q.push_back(fb_held);
      end
      fb_held = item;
      fb_held_valid = 1'b1;
    end else if (rst_n && expect_q.size() > 0 && expect_q[0].cycle <= cycle) begin
      fail($sformatf("cycle %0d: output beat missing", cycle));
      void'(expect_q.pop_front());
    end

    // CONTROL AND RESET
    restart  = 1'b0;
    pol_same = 1'b0;
    if (running && beat_index < beats && reset_left == 0) apply_events();
    if (beat_index == dd_rearm_beat) dd = 1'b1;
    prev_rst = !rst_n;
    if (reset_left > 0) begin
      rst_n = 1'b0;
      reset_left--;
      clear_model();
    end else begin
      rst_n = 1'b1;
    end

    // INPUT BEAT
    // Bubbles come at random, never two in a row and never in the first clock after reset.
    in_valid = 1'b0;
    in_move  = '0;
    if (running && beat_index < beats) begin
      if (last_bubble || prev_rst || ($urandom % 8) != 0) begin
        in_valid = 1'b1;
        for (int i = 0; i < SAMPLES; i++) begin
          automatic int k = beat_index * SAMPLES + i;
          in_x[i].re = SAMPLE_W'(input_re[0][k]);
          in_x[i].im = SAMPLE_W'(input_im[0][k]);
          in_y[i].re = SAMPLE_W'(input_re[1][k]);
          in_y[i].im = SAMPLE_W'(input_im[1][k]);
        end
        driven_beat = beat_index;
        beat_index++;
        last_bubble = 1'b0;
      end else begin
        last_bubble = 1'b1;
      end
    end
    log_rst.push_back(!rst_n);
    log_restart.push_back(restart);
    log_freeze.push_back(freeze);
    log_next_tag.push_back(next_tag);
    log_block_shift.push_back(int'(cfg.block_shift));
    log_in_valid.push_back(in_valid && rst_n);
    if (in_valid && rst_n) begin
      pending_t beat;
      automatic int since_reset = (seen_re[0].size() - (TAPS - 1)) / SAMPLES;
      if (marks_every > 0 && since_reset % marks_every == marks_every - 1) begin
        automatic mark_t mark;
        automatic int symbol;
        in_move.valid = 1'b1;
        in_move.lane = 8'($urandom_range(SAMPLES - 1));
        in_move.symbols = 4'($urandom_range(3) + 1);
        if ($urandom_range(1)) in_move.symbols = -in_move.symbols;
        // First symbol k whose centre input sample 2k+1-TAPS/2 is at or after the mark
        symbol = (SAMPLES * since_reset + int'(in_move.lane)) / 2 - TAPS;
        if (symbol < 0) symbol = 0;
        while (2 * symbol + 1 - TAPS / 2 < SAMPLES * since_reset + int'(in_move.lane)) symbol++;
        mark.beat = symbol / LANES;
        mark.lane = symbol % LANES;
        mark.symbols = int'(in_move.symbols);
        mark_q.push_back(mark);
      end
      beat.cycle = cycle;
      beat.base  = seen_re[0].size();
      beat.beat  = driven_beat;
      beat.tag   = next_tag;
      pending_q.push_back(beat);
      for (int i = 0; i < SAMPLES; i++) begin
        seen_re[0].push_back(int'(in_x[i].re));
        seen_im[0].push_back(int'(in_x[i].im));
        seen_re[1].push_back(int'(in_y[i].re));
        seen_im[1].push_back(int'(in_y[i].im));
      end
      next_tag++;
    end

    // FEEDBACK
    fb_valid = 1'b0;
    if (rst_n && fb_q.size() > 0 && fb_q[0].due == cycle) begin
      automatic feedback_t item = fb_q.pop_front();
      fb_valid = 1'b1;
      fb_sent++;
      fb_tag = item.tag;
      for (int l = 0; l < LANES; l++) begin
        fb_x[l] = item.x[l];
        fb_y[l] = item.y[l];
      end
      log_fb_out_cycle.push_back(item.out_cycle);
    end else begin
      log_fb_out_cycle.push_back(0);
    end
    log_fb_valid.push_back(fb_valid);
    log_fb_tag.push_back(fb_tag);

    cycle++;
  end

  // BLOCK RULE AND UPDATE LATENCY
  // Replays the feedback log through the rule of the specification: which feedback beats
  // count, where blocks end, when taps are written, and when they may change at all.
  typedef struct {
    int accepted;
    int out_cycle;
  } grad_t;

  task automatic replay();
    int n = log_rst.size() - 1;
    bit waiting = 1'b1;
    tag_t start_tag = '0;
    int count = 0;
    int block_len = 1;
    int writes = 0;
    int writes_seen = 0;
    int max_latency = 0;
    grad_t accum_q[$];
    grad_t write_q[$];
    bit expect_change[] = new[n + 2];

    for (int t = 0; t < n; t++) begin
      bit reseed = log_restart[t] || log_diverged[t+1] || log_singular[t+1] || log_move[t];
      if (log_rst[t] || reseed) begin
        expect_change[t+1] = 1'b1;
        accum_q.delete();
        write_q.delete();
        count = 0;
        waiting = 1'b1;
        start_tag = log_rst[t] ? tag_t'(0) : log_next_tag[t] + tag_t'(log_in_valid[t]);
        continue;
      end

      if (accum_q.size() > 0 && accum_q[0].accepted == t - 5) begin
        grad_t beat = accum_q.pop_front();
        if (count == 0) begin
          int shift = log_block_shift[t];
          block_len = 1 << ((shift > BLOCK_SHIFT_MAX) ? BLOCK_SHIFT_MAX : shift);
        end
        if (count == block_len - 1) begin
          write_q.push_back(beat);
          count = 0;
        end else begin
          count++;
        end
      end

      if (write_q.size() > 0 && write_q[0].accepted + 7 == t) begin
        grad_t beat = write_q.pop_front();
        if (!log_freeze[t]) begin
          int latency = t + 1 - beat.out_cycle;
          expect_change[t+1] = 1'b1;
          writes++;
          if (log_taps_changed[t+1]) writes_seen++;
          if (latency > max_latency) max_latency = latency;
          if (latency > UPDATE_BUDGET) begin
            fail($sformatf(
                 "cycle %0d: taps in use %0d clocks after the block's last output", t + 1, latency
                 ));
          end
        end
      end

      if (log_fb_valid[t] && (!waiting || log_fb_tag[t] == start_tag)) begin
        grad_t beat;
        beat.accepted  = t;
        beat.out_cycle = log_fb_out_cycle[t];
        accum_q.push_back(beat);
        waiting = 1'b0;
      end
    end

    for (int t = 1; t <= n; t++) begin
      if (log_taps_changed[t] && !expect_change[t]) begin
        fail($sformatf("cycle %0d: taps changed outside a block write or re-seed", t));
      end
    end
    $display("block rule: %0d tap writes, %0d visible, update latency at most %0d clocks", writes,
             writes_seen, max_latency);
    if (writes == 0 || writes_seen * 10 < writes * 9) fail("too few tap writes seen");
  endtask

  // SEQUENCE
  task automatic run_case();
    int rc;

    rc = $system(
        $sformatf("%s gen --case %s --lanes %0d --dir %s", model_cmd, case_name, LANES, case_name));
    if (rc != 0) $fatal(1, "model generation failed for %s", case_name);
    load_case();
    max_cycles = beats * 3 / 2 + 2000;
    fd_out = $fopen({case_name, "/rtl_out.txt"}, "w");

    start_request = 1'b1;
    @(negedge clk);
    while (start_request || beat_index < beats) @(negedge clk);
    repeat (100) @(negedge clk);
    running = 1'b0;
    $fclose(fd_out);

    replay();

    case (case_name)
      "singular": begin
        int early = 0;
        int late = 0;
        foreach (singular_pulses[i]) begin
          if (singular_pulses[i] < pol_same_cycle) early++;
          else if (singular_pulses[i] < pol_same_cycle + 200) late++;
        end
        $display("singular pulses: %0d before the pol_same report, %0d after it", early, late);
        if (early == 0) fail("no re-seed while Y converged onto X");
        if (late == 0) fail("no re-seed on the pol_same report");
      end
      "diverge": begin
        int corrupt = 0;
        int limit = 0;
        foreach (diverged_pulses[i]) begin
          if (diverged_pulses[i] >= fb_corrupt_on && diverged_pulses[i] < fb_corrupt_off + 200) begin
            corrupt++;
          end
          if (diverged_pulses[i] >= tap_limit_cycle[0] && diverged_pulses[i] < tap_limit_cycle[1] + 200)
          begin
            limit++;
          end
        end
        $display("divergence restarts: %0d on error power, %0d on tap energy", corrupt, limit);
        foreach (diverged_pulses[i])
        $display("divergence restart at clock %0d", diverged_pulses[i]);
        $display("feedback corrupt from clock %0d to %0d, tap limit from clock %0d to %0d",
                 fb_corrupt_on, fb_corrupt_off, tap_limit_cycle[0], tap_limit_cycle[1]);
        if (corrupt == 0) fail("no restart on error power");
        if (limit == 0) fail("no restart on tap energy");
      end
      "ddswitch": begin
        if (dd_fall_cycle < 0) fail("i_dd never fell");
      end
      "leak": begin
        // With the step at its smallest, only leakage moves the taps.
        $display("tap energy %0d at the leak change, %0d at the end", leak_energy,
                 status.tap_energy);
        if (leak_energy < 256 || int'(status.tap_energy) * 64 > leak_energy) begin
          fail("taps did not leak away");
        end
      end
      "move", "move_fraction": begin
        // Every jump is followed by a move, and blocks stay below the move level soon after.
        foreach (jump_cycles[j]) begin
          int first_move = -1;
          int last_high = -1;
          int next_jump = (j + 1 < jump_cycles.size()) ? jump_cycles[j+1] : cycle;
          foreach (move_pulses[i]) begin
            if (move_pulses[i] >= jump_cycles[j] && move_pulses[i] < next_jump && first_move < 0)
              first_move = move_pulses[i];
          end
          foreach (high_cycles[i]) begin
            if (high_cycles[i] >= jump_cycles[j] && high_cycles[i] < next_jump)
              last_high = high_cycles[i];
          end
          $display(
              "jump at clock %0d: first move %0d clocks after it, last high block %0d clocks after it",
              jump_cycles[j], first_move - jump_cycles[j], last_high - jump_cycles[j]);
          if (first_move < 0 || first_move - jump_cycles[j] > MOVE_TIME)
            fail($sformatf(
                 "no tap move within %0d clocks of the jump at clock %0d", MOVE_TIME, jump_cycles[j]
                 ));
          // The trials cannot take out a fraction of a sample, which LMS does slowly.
          if (case_name == "move" && last_high - jump_cycles[j] > RECOVER_TIME)
            fail($sformatf(
                 "block above %0d error power %0d clocks after the jump at clock %0d",
                 RECOVER_POWER,
                 last_high - jump_cycles[j],
                 jump_cycles[j]
                 ));
        end
        $display("tap moves: %0d", move_pulses.size());
      end
      default: ;
    endcase
    if (jump_cycles.size() == 0 && move_pulses.size() != 0)
      fail($sformatf(
           "%0d tap moves without a moved input, the first at clock %0d",
           move_pulses.size(),
           move_pulses[0]
           ));

    rc = $system($sformatf("%s score --case %s --lanes %0d --dir %s", model_cmd, case_name, LANES,
                           case_name));
    if (rc != 0) fail($sformatf("%s: float model comparison failed", case_name));
  endtask

  initial begin
    string cases;
    int start;

    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "plusarg +cases= missing");
    if (!$value$plusargs("marks=%d", marks_every)) marks_every = 0;
    marks_seen = 0;
    verbose = $test$plusargs("verbose");
    model_cmd = "python3 \"${root:-.}/dv/unit/eq/eq_model.py\"";
    rst_n = 1'b0;
    in_valid = 1'b0;
    fb_valid = 1'b0;
    restart = 1'b0;
    dd = 1'b0;
    freeze = 1'b0;
    pol_same = 1'b0;
    clear_model();

    // comma-separated list of cases, each run from reset
    start = 0;
    for (int i = 0; i <= cases.len(); i++) begin
      if (i == cases.len() || cases[i] == ",") begin
        case_name = cases.substr(start, i - 1);
        start = i + 1;
        $display("case %s", case_name);
        run_case();
      end
    end

    if (marks_every > 0) begin
      $display("marks checked: %0d", marks_seen);
      if (marks_seen == 0) fail("no mark checked");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
