// Carrier path foe, cpe and unwrap in a loop, checked against the serial reference.
module tb_carrier;
  import pdsp_pkg::*;
  import carrier_model_pkg::*;

  parameter int LANES = 16;

  localparam int AHEAD = (5 + LANES - 1) / LANES;
  // beats that pdsp_frame erases ahead of a rising step flag
  localparam int REACH = ((LANES + 190) / LANES + 6 > 55 ? (LANES + 190) / LANES + 6 : 55) - 3;
  localparam int FOLLOW_LATENCY = 47;  // beats from a followed step to its flag, a-priori mode
  localparam real TWO_PI = 6.28318530717958647692;
  localparam real LOWEST_SNR_DB = 9.8;  // lowest Es/N0 that the receiver serves

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic restart;
  foe_cfg_t foe_cfg;
  unwrap_cfg_t unwrap_cfg;
  logic in_valid;
  tag_t in_tag;
  eq_sample_t [LANES-1:0] in_x;
  eq_sample_t [LANES-1:0] in_y;

  logic foe_valid;
  beat_side_t foe_side;
  polar_t [LANES-1:0] foe_x;
  polar_t [LANES-1:0] foe_y;
  foe_status_t foe_status;
  logic cpe_valid;
  beat_side_t cpe_side;
  cpe_sym_t [LANES-1:0] cpe_x;
  cpe_sym_t [LANES-1:0] cpe_y;
  logic unwrap_valid;
  beat_side_t unwrap_side;
  soft_sym_t [LANES-1:0] unwrap_x;
  soft_sym_t [LANES-1:0] unwrap_y;
  logic fb_valid;
  tag_t fb_tag;
  fb_sym_t [LANES-1:0] fb_x;
  fb_sym_t [LANES-1:0] fb_y;
  unwrap_status_t unwrap_status;

  // REGISTER RESET VALUES
  // The register file is held in reset, so its configuration stays at the reset values.
  cfg_t reset_cfg;

  pdsp_csr #(
      .LANES(LANES)
  ) u_csr (
      .i_clk            (clk),
      .i_rst_n          (1'b0),
      .i_psel           (1'b0),
      .i_penable        (1'b0),
      .i_pwrite         (1'b0),
      .i_paddr          ('0),
      .i_pwdata         ('0),
      .i_pstrb          ('0),
      .i_pprot          ('0),
      .o_prdata         (),
      .o_pready         (),
      .o_pslverr        (),
      .o_irq            (),
      .o_cfg            (reset_cfg),
      .i_status         ('0),
      .i_mon            ('0),
      .o_cap_arm        (),
      .o_cap_read       (),
      .o_cap_addr       (),
      .o_dp_rst_req     (),
      .o_unit_rst_n     (),
      .i_egress_rst_done(1'b0),
      .o_trunc_pending  (),
      .i_trunc_taken    (1'b0)
  );

  pdsp_foe #(
      .LANES(LANES)
  ) u_foe (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_cfg     (foe_cfg),
      .i_restart (restart),
      .i_valid   (in_valid),
      .i_tag     (in_tag),
      .i_move    ('0),
      .i_x       (in_x),
      .i_y       (in_y),
      .i_fb_valid(fb_valid),
      .i_fb_x    (fb_x),
      .i_fb_y    (fb_y),
      .o_valid   (foe_valid),
      .o_side    (foe_side),
      .o_x       (foe_x),
      .o_y       (foe_y),
      .o_status  (foe_status)
  );

  pdsp_cpe #(
      .LANES(LANES)
  ) u_cpe (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(foe_valid),
      .i_side (foe_side),
      .i_x    (foe_x),
      .i_y    (foe_y),
      .o_valid(cpe_valid),
      .o_side (cpe_side),
      .o_x    (cpe_x),
      .o_y    (cpe_y)
  );

  pdsp_unwrap #(
      .LANES(LANES)
  ) u_unwrap (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_cfg     (unwrap_cfg),
      .i_valid   (cpe_valid),
      .i_side    (cpe_side),
      .i_x       (cpe_x),
      .i_y       (cpe_y),
      .o_valid   (unwrap_valid),
      .o_side    (unwrap_side),
      .o_x       (unwrap_x),
      .o_y       (unwrap_y),
      .o_fb_valid(fb_valid),
      .o_fb_tag  (fb_tag),
      .o_fb_x    (fb_x),
      .o_fb_y    (fb_y),
      .o_status  (unwrap_status)
  );

  // SCENARIO
  string scenario;
  int beats;
  real phase0;  // carrier phase, radians
  real freq_a;  // IF before the step, cycles per symbol
  real freq_b;  // IF after the step
  int step_beat;
  int step_lane;  // first lane of step_beat at the new offset
  real noise;  // standard deviation per component
  real linewidth;  // laser linewidth times the symbol period
  int dump;  // file of stimulus and decisions, 0 when not written
  real amplitude;
  int bubble_percent;
  int resets;
  int short_reset;  // beat of a one-clock reset taken at feedback block position 15
  int restarts;
  int burst_start;  // noise burst, beats
  int dark_start;  // the signal is gone from this beat on, 0 never
  int burst_end;
  real burst_noise;
  int settle_beats;
  int flag_settle;  // beats before the step flag is watched
  int expected_rotation;  // -1 when any constant rotation is allowed

  carrier_model model;
  int errors;
  int cycle;
  int foe_in_cycle[$];
  int cpe_in_cycle[$];
  int unwrap_in_cycle[$];
  int fb_in_cycle[$];
  typedef logic [1:0][LANES-1:0][1:0] quads_t;

  quads_t tx_quadrant[$];
  int tx_index[$];
  int beat_number;
  int fb_expected[$];
  int rotation[2];
  int symbol_errors;
  int symbols_checked;
  int sign_errors;
  int step_flags_before;
  int step_flag_beat;
  int max_freq;
  int bound_pulses;
  int lock_lost_pulses;
  int restart_beats[$];
  int restart_flagged;  // restarts followed by a flagged beat
  int restart_cleared;  // restarts after which the flag fell again
  bit restart_clear[8];
  int unflagged_off;  // unflagged beats with an estimate off by more than the fast threshold
  int off_last;  // last beat whose estimate is off by more than the fast threshold
  int flag_last;  // last flagged beat
  int settled_beat;  // first unflagged beat after reset
  int flags_after_settle;  // flagged beats after it, before any step
  int late_beats;  // unflagged beats between a step and its first flag
  int stated_latency;  // step detector latency of the specification, beats
  int off_beats;  // beats with no majority rotation on a polarization
  int off_unflagged;  // of them, unflagged and later than the stated latency after the step
  int off_first_unflagged;
  bit beat_flag[];  // step flag of every beat at the unwrap output
  bit beat_event[];  // a rotation change or an off beat
  int uncovered;  // events from the step to the last flag that frame would not erase
  int tail_changes;  // rotation changes after the step's flag episode
  int episode_end;  // last flagged beat of the step's episode
  int beat_rotation[2];  // majority rotation of the last beat, -1 before the first
  int rotation_changes[3];  // before the step, in its first 400 beats, later
  int checked_foe, checked_cpe, checked_unwrap, checked_fb;
  int foe_last_beat;  // last beat out of foe
  int lock_beat;  // last beat out of foe when the lock first rose
  int lost_beat;  // and when it was first lost
  bit relocked;
  int dark_error;  // estimate error in the last beat before the dark

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // QPSK point index of bits (b1, b0): 00, 01, 11, 10 give quadrants 0 to 3
  function automatic int quadrant_of(input int b1, input int b0);
    return b1 ? (b0 ? 2 : 3) : (b0 ? 1 : 0);
  endfunction

  function automatic real gauss();
    real u1, u2;
    u1 = ($urandom % 1000000 + 1) / 1000001.0;
    u2 = ($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic int clip(input real v);
    int r;
    r = $rtoi(v >= 0 ? v + 0.5 : v - 0.5);
    if (r > 2047) r = 2047;
    if (r < -2047) r = -2047;
    return r;
  endfunction

  // STIMULUS BEAT
  real carrier;
  int  symbol_index;

  task automatic make_beat(output int re[2][], output int im[2][], output quads_t quads);
    real f;
    for (int p = 0; p < 2; p++) begin
      re[p] = new[LANES];
      im[p] = new[LANES];
    end
    for (int l = 0; l < LANES; l++) begin
      f = beat_number > step_beat || beat_number == step_beat && l >= step_lane ? freq_b : freq_a;
      carrier = carrier + TWO_PI * f;
      if (linewidth > 0.0) carrier = carrier + $sqrt(TWO_PI * linewidth) * gauss();
      if (carrier > 3.14159265358979) carrier -= TWO_PI;
      if (carrier < -3.14159265358979) carrier += TWO_PI;
      for (int p = 0; p < 2; p++) begin
        int b0, b1;
        real i_val, q_val, angle, sigma;
        b0 = $urandom % 2;
        b1 = $urandom % 2;
        quads[p][l] = 2'(quadrant_of(b1, b0));
        i_val = amplitude * (1 - 2 * b0);
        q_val = amplitude * (1 - 2 * b1);
        if (dark_start > 0 && beat_number >= dark_start) begin
          i_val = 0.0;
          q_val = 0.0;
        end
        angle = carrier + phase0;
        sigma = beat_number >= burst_start && beat_number < burst_end ? burst_noise : noise;
        re[p][l] = clip(i_val * $cos(angle) - q_val * $sin(angle) + sigma * gauss());
        im[p][l] = clip(i_val * $sin(angle) + q_val * $cos(angle) + sigma * gauss());
        if (dump != 0) $fdisplay(dump, "i %0d %0d %0d %0d %0d %0d", beat_number, p, l, quads[p][l],
                                 re[p][l], im[p][l]);
      end
    end
  endtask

  // OUTPUT CHECKS
  function automatic void check_outputs();
    if (foe_valid) begin
      beat_t e;
      int entered;
      if (model.foe_out.size() == 0) fail("foe beat with none expected");
      else begin
        e = model.foe_out.pop_front();
        entered = foe_in_cycle.pop_front();
        if (cycle - entered != 6) fail($sformatf("foe latency %0d", cycle - entered));
        if (foe_side.tag != tag_t'(e.tag) || foe_side.freq != freq_t'(e.freq)
            || foe_side.step != e.step)
        begin
          int tag, freq, step;
          tag  = int'(foe_side.tag);
          freq = int'(foe_side.freq);
          step = int'(foe_side.step);
          fail($sformatf(
               "foe side tag %0d freq %0d step %0d, expected %0d %0d %0d",
               tag,
               freq,
               step,
               e.tag,
               e.freq,
               e.step
               ));
        end
        for (int l = 0; l < LANES; l++) begin
          if (foe_x[l].psi != angle_t'(e.sym[0][l].psi) || foe_x[l].mag != mag_t'(e.sym[0][l].mag)
              || foe_y[l].psi != angle_t'(e.sym[1][l].psi)
              || foe_y[l].mag != mag_t'(e.sym[1][l].mag))
            fail($sformatf(
                 "foe lane %0d psi/mag %0d %0d %0d %0d expected %0d %0d %0d %0d",
                 l,
                 foe_x[l].psi,
                 foe_x[l].mag,
                 foe_y[l].psi,
                 foe_y[l].mag,
                 e.sym[0][l].psi,
                 e.sym[0][l].mag,
                 e.sym[1][l].psi,
                 e.sym[1][l].mag
                 ));
        end
        if (foe_side.freq > FREQ_LIMIT || foe_side.freq < -FREQ_LIMIT) fail("freq beyond limit");
        if ((foe_side.freq < 0 ? -foe_side.freq : foe_side.freq) > max_freq)
          max_freq = foe_side.freq < 0 ? -foe_side.freq : foe_side.freq;
        checked_foe++;
      end
      cpe_in_cycle.push_back(cycle);
    end

    if (cpe_valid) begin
      beat_t e;
      if (model.cpe_out.size() == 0) fail("cpe beat with none expected");
      else begin
        e = model.cpe_out.pop_front();
        if (cpe_in_cycle.size() <= AHEAD) fail("cpe released early");
        else if (cycle - cpe_in_cycle[AHEAD] != 9)
          fail($sformatf("cpe latency %0d", cycle - cpe_in_cycle[AHEAD]));
        void'(cpe_in_cycle.pop_front());
        if (cpe_side.tag != tag_t'(e.tag) || cpe_side.freq != freq_t'(e.freq)) fail("cpe side");
        for (int l = 0; l < LANES; l++) begin
          if (cpe_x[l].phi != qangle_t'(e.sym[0][l].phi) || cpe_y[l].phi != qangle_t'(e.sym[1][l].phi)
              || cpe_x[l].psi != angle_t'(e.sym[0][l].psi) || cpe_y[l].mag != mag_t'(e.sym[1][l].mag))
            fail($sformatf(
                 "cpe lane %0d phi %0d %0d expected %0d %0d",
                 l,
                 cpe_x[l].phi,
                 cpe_y[l].phi,
                 e.sym[0][l].phi,
                 e.sym[1][l].phi
                 ));
        end
        checked_cpe++;
      end
      unwrap_in_cycle.push_back(cycle);
      fb_in_cycle.push_back(cycle);
    end

    if (fb_valid) begin
      soft_beat_t e;
      if (model.unwrap_out.size() <= fb_expected.size()) fail("feedback with none expected");
      else begin
        int index;
        index = fb_expected.size();
        e = model.unwrap_out[index];
        fb_expected.push_back(index);
        if (cycle - fb_in_cycle.pop_front() != 3) fail("feedback latency");
        if (fb_tag != tag_t'(e.tag)) fail("feedback tag");
        for (int l = 0; l < LANES; l++) begin
          if (fb_x[l].theta != angle_t'(e.theta[0][l]) || fb_y[l].theta != angle_t'(e.theta[1][l])
              || fb_x[l].dec != 2'(e.dec[0][l]) || fb_y[l].dec != 2'(e.dec[1][l]))
            fail($sformatf(
                 "feedback lane %0d theta %0d %0d expected %0d %0d",
                 l,
                 fb_x[l].theta,
                 fb_y[l].theta,
                 e.theta[0][l],
                 e.theta[1][l]
                 ));
        end
        checked_fb++;
      end
    end

    if (unwrap_valid) begin
      soft_beat_t e;
      if (model.unwrap_out.size() == 0) fail("unwrap beat with none expected");
      else begin
        quads_t quads;
        int index;
        e = model.unwrap_out.pop_front();
        void'(fb_expected.pop_front());
        quads = tx_quadrant.pop_front();
        index = tx_index.pop_front();
        if (cycle - unwrap_in_cycle.pop_front() != 5) fail("unwrap latency");
        if (unwrap_side.tag != tag_t'(e.tag) || unwrap_side.step != e.step) fail("unwrap side");
        for (int p = 0; p < 2; p++) begin
          for (int l = 0; l < LANES; l++) begin
            soft_sym_t s;
            int decided, offset;
            s = p == 0 ? unwrap_x[l] : unwrap_y[l];
            if (s.dec != 2'(e.dec[p][l]) || s.llr0 != llr_t'(e.llr0[p][l])
                || s.llr1 != llr_t'(e.llr1[p][l]) || s.rel != rel_t'(e.rel[p][l])
                || s.jump != e.jump[p][l])
              fail($sformatf(
                   "unwrap pol %0d lane %0d dec %0d llr %0d %0d rel %0d jump %0d expected %0d %0d %0d %0d %0d",
                   p,
                   l,
                   s.dec,
                   s.llr0,
                   s.llr1,
                   s.rel,
                   s.jump,
                   e.dec[p][l],
                   e.llr0[p][l],
                   e.llr1[p][l],
                   e.rel[p][l],
                   e.jump[p][l]
                   ));
            // physical checks, independent of the reference
            if ((s.llr0 > 0 && s.dec[0]) || (s.llr0 < 0 && !s.dec[0])
                || (s.llr1 > 0 && s.dec[1]) || (s.llr1 < 0 && !s.dec[1]))
              sign_errors++;
            if (dump != 0)
              $fdisplay(dump, "o %0d %0d %0d %0d", index, p, l, quadrant_of(s.dec[1], s.dec[0]));
            if (index >= settle_beats) begin
              decided = quadrant_of(s.dec[1], s.dec[0]);
              offset  = (decided - quads[p][l] + 4) % 4;
              if (rotation[p] < 0) rotation[p] = offset;
              symbols_checked++;
              if (offset != rotation[p]) symbol_errors++;
              if (noise == 0.0 && (s.llr0 == 0 || s.llr1 == 0)) sign_errors++;
            end
          end
        end
        if (scenario == "step_sweep" || scenario == "slip_probe" || scenario == "step_small"
            || scenario == "step_cost" || scenario == "step_quiet")
          watch_rotation(index, quads, unwrap_side.step);
        checked_unwrap++;
      end
    end

    if (foe_status.bound_restart) bound_pulses++;
    if (foe_status.lock_lost) lock_lost_pulses++;
    if (foe_status.lock && lock_beat < 0) lock_beat = foe_last_beat;
    if (foe_status.lock_lost && lost_beat < 0) lost_beat = foe_last_beat;
    if (foe_status.lock && lost_beat >= 0) relocked = 1'b1;
  endfunction

  // ROTATION WATCH
  // A beat is off when neither polarization keeps one rotation over at least half of its
  // symbols. An aliased estimate turns each symbol by another quadrant and a run of slips
  // does the same, while one slip or a constant rotation leaves a majority that the
  // pilots can correct.
  function automatic void watch_rotation(input int index, input quads_t quads, input bit flag);
    bit off;
    off = 1'b0;
    if (index < beat_flag.size()) beat_flag[index] = flag;
    for (int p = 0; p < 2; p++) begin
      int count[4];
      int most;
      count = '{0, 0, 0, 0};
      for (int l = 0; l < LANES; l++) begin
        soft_sym_t s;
        s = p == 0 ? unwrap_x[l] : unwrap_y[l];
        count[(quadrant_of(s.dec[1], s.dec[0]) - quads[p][l] + 4) % 4]++;
      end
      most = count.max()[0];
      if (2 * most < LANES) off = 1'b1;
      else if (index >= flag_settle) begin
        int r;
        r = 0;
        for (int q = 1; q < 4; q++) if (count[q] > count[r]) r = q;
        if (beat_rotation[p] >= 0 && r != beat_rotation[p]) begin
          rotation_changes[index < step_beat ? 0 : index < step_beat + 400 ? 1 : 2]++;
          if (index < beat_event.size()) beat_event[index] = 1'b1;
          if (index >= step_beat && index < step_beat + 400)
            $display("rotation change pol %0d at %0d beats after the step", p, index - step_beat);
        end
        beat_rotation[p] = r;
      end
    end
    if (!off || index < flag_settle) return;
    off_beats++;
    if (index < beat_event.size()) beat_event[index] = 1'b1;
    if (!flag && index >= step_beat + stated_latency) begin
      off_unflagged++;
      if (off_first_unflagged < 0) off_first_unflagged = index;
    end
  endfunction

  // ERASURE COVER
  // pdsp_frame erases every flagged beat and the REACH beats ahead of a rising flag. The
  // step's episode runs from its first flagged beat to the last one before a gap longer
  // than REACH. From the step to the end of the episode every rotation change and off
  // beat must lie in the erasure, and the changes after it are counted as the tail.
  // A step inside the range is followed within 24 blocks, from an estimate settled before it
  function automatic void check_followed();
    if (off_last + 1 - step_beat > 384)
      fail($sformatf("step followed %0d beats after it, more than 24 blocks",
                     off_last + 1 - step_beat));
    if (settled_beat < 0 || settled_beat > flag_settle) fail("estimate not settled before the step");
    if (flags_after_settle != 0) fail("step flag raised before the step");
  endfunction

  function automatic void check_cover();
    episode_end = -1;
    for (int i = step_beat; i < beat_flag.size(); i++) begin
      if (beat_flag[i]) episode_end = i;
      else if (episode_end >= 0 && i - episode_end > REACH) break;
    end
    for (int i = step_beat; i < beat_event.size(); i++) begin
      bit covered;
      if (!beat_event[i]) continue;
      if (i > episode_end) begin
        tail_changes++;
        continue;
      end
      covered = beat_flag[i];
      for (int j = i + 1; j <= i + REACH && j < beat_flag.size(); j++)
        if (beat_flag[j] && !beat_flag[j-1]) covered = 1'b1;
      if (!covered) begin
        uncovered++;
        $display("beat %0d, %0d after the step, changes rotation outside the erasure", i,
                 i - step_beat);
      end
    end
  endfunction

  // Rising edges of the flag after the step's episode
  function automatic int later_rises();
    int n;
    n = 0;
    for (int i = episode_end + 1; i < beat_flag.size(); i++)
      if (beat_flag[i] && !beat_flag[i-1]) n++;
    return n;
  endfunction

  function automatic int flag_rises();
    int n;
    n = 0;
    for (int i = step_beat; i < beat_flag.size(); i++)
      if (beat_flag[i] && (i == 0 || !beat_flag[i-1])) n++;
    return n;
  endfunction

  // STEP FLAG WATCH
  function automatic void watch_step(input int index, input bit flag, input int freq);
    foe_last_beat = index;
    if (dark_start > 0 && index == dark_start - 1) begin
      dark_error = freq - $rtoi(freq_b * 65536.0);
      if (dark_error < 0) dark_error = -dark_error;
    end
    if (step_beat > 0 && index < step_beat && index >= flag_settle && flag) step_flags_before++;
    if (step_beat > 0 && index >= step_beat && step_flag_beat < 0 && flag) step_flag_beat = index;

    // Capture of a small step, against the true offset after it
    if (flag) flag_last = index;
    if ((scenario == "step_small" || scenario == "step_burst" || scenario == "step_quiet")
        && index >= step_beat) begin
      int error_units;
      error_units = freq - $rtoi(freq_b * 65536.0);
      if (error_units < 0) error_units = -error_units;
      if (error_units > 4 * int'(foe_cfg.fast_thresh)) off_last = index;
    end

    // Once the estimate first settled, only a step above the step level may raise the flag
    if (!flag && settled_beat < 0) settled_beat = index;
    if (flag && settled_beat >= 0 && (step_beat == 0 || index < step_beat)) flags_after_settle++;

    // Large step at the reset configuration. The update that sees it takes effect within
    // three blocks, and from then on every unflagged beat must carry an estimate within the
    // fast threshold of the true offset.
    if (scenario == "step_large" && index >= step_beat) begin
      int error_units;
      error_units = freq - $rtoi(freq_b * 65536.0);
      if (error_units < 0) error_units = -error_units;
      if (!flag && error_units > 4 * int'(foe_cfg.fast_thresh) + 128) begin
        if (index < step_beat + 48) late_beats++;
        else begin
          unflagged_off++;
          $display("unflagged beat %0d with freq %0d, offset %0d", index, freq,
                   $rtoi(freq_b * 65536.0));
        end
      end
    end

    // Restart rule, checked against the true offset. An unflagged beat must carry an
    // estimate within the fast threshold of the offset, except between the step and the
    // bound restart it causes, where the step detector and the bound flag take over.
    if (scenario == "restart_flag") begin
      int target, error_units;
      target = $rtoi((index >= step_beat ? freq_b : freq_a) * 65536.0);
      error_units = freq - target;
      if (error_units < 0) error_units = -error_units;
      if (!flag && error_units > 4 * int'(foe_cfg.fast_thresh) + 512
          && !(index >= step_beat && bound_pulses == 0))
        unflagged_off++;
      foreach (restart_beats[k]) begin
        if (index == restart_beats[k] && flag) restart_flagged++;
        if (index > restart_beats[k] && (k + 1 == restart_beats.size()
            || index < restart_beats[k+1]) && !flag && !restart_clear[k]) begin
          restart_clear[k] = 1'b1;
          restart_cleared++;
        end
      end
    end
  endfunction

  int foe_beat_number[$];

  task automatic tick();
    @(posedge clk);
    @(negedge clk);
    in_valid = 1'b0;
    restart  = 1'b0;
  endtask

  // Outputs are sampled at the clock edge, before the design updates them.
  always @(posedge clk) begin
    if (rst_n) begin
      check_outputs();
      if (foe_valid) watch_step(foe_beat_number.pop_front(), foe_side.step, int'(foe_side.freq));
    end
    cycle++;
  end

  // MAIN
  // foe fields at the register file's reset values
  function automatic void reset_foe_cfg();
    int m_fast;
    foe_cfg = reset_cfg.foe;
    if ($value$plusargs("m_fast=%d", m_fast)) foe_cfg.m_fast = 4'(m_fast);
  endfunction

  function automatic void configure(input string name, input real value);
    int shift;
    real snr_db;  // symbol SNR of the scenarios at the reset configuration
    if (!$value$plusargs("snr_db=%f", snr_db)) snr_db = 12.0;
    phase0 = 0.0;
    freq_a = 0.0;
    freq_b = 0.0;
    step_beat = 0;
    step_lane = 0;
    noise = 0.0;
    linewidth = 0.0;
    amplitude = 700.0;
    bubble_percent = 12;
    resets = 0;
    short_reset = -1;
    restarts = 0;
    burst_start = 0;
    burst_end = 0;
    burst_noise = 0.0;
    dark_start = 0;
    settle_beats = 64;
    flag_settle = 0;
    expected_rotation = 0;
    foe_cfg = '0;
    foe_cfg.m = 4'd3;
    foe_cfg.m_fast = 4'd1;
    foe_cfg.fast_thresh = 10'd640;
    foe_cfg.bound_updates = 8'd6;
    foe_cfg.lock_on = 10'd20;
    foe_cfg.lock_off = 10'd40;
    foe_cfg.step_thresh = 10'd24;
    unwrap_cfg.snr_shift = 4'd2;
    unwrap_cfg.llr_target = 8'd32;
    if ($value$plusargs("snr_shift=%d", shift)) unwrap_cfg.snr_shift = 4'(shift);
    case (name)
      "phase": phase0 = value * TWO_PI / 360.0;
      "phase_any": begin
        phase0 = value * TWO_PI / 360.0;
        expected_rotation = -1;
      end
      "if": begin
        freq_a = value;
        freq_b = freq_a;
        noise = 60.0;
        settle_beats = 600;
        expected_rotation = -1;
      end
      "step": begin
        freq_a = 0.1;
        freq_b = -0.1;
        step_beat = 800;
        flag_settle = 400;
        settle_beats = 2000;
        noise = 40.0;
        expected_rotation = -1;
      end
      "fast": begin
        freq_a = 0.08;
        freq_b = 0.08;
        foe_cfg.m = 4'd8;
        foe_cfg.m_fast = 4'd1;
        foe_cfg.fast_thresh = 10'd128;
        noise = 40.0;
        settle_beats = 1000000;
        expected_rotation = -1;
      end
      "aposteriori": begin
        freq_a = 0.06;
        freq_b = 0.06;
        foe_cfg.aposteriori = 1'b1;
        restarts = 2;
        noise = 40.0;
        settle_beats = 2000;  // after the last restart, which slips while the estimate is zero
        expected_rotation = -1;
      end
      "aposteriori_reset": begin
        freq_a = 0.06;
        freq_b = 0.06;
        foe_cfg.aposteriori = 1'b1;
        noise = 40.0;
        resets = 2;
        short_reset = 320;
        settle_beats = 1000000;
        expected_rotation = -1;
      end
      "step_small", "step_burst", "step_quiet": begin
        // value is the step in cycles per symbol, every foe field at its reset value
        freq_b = value;
        step_beat = 800;
        linewidth = 1.0e-3;
        noise = amplitude / $pow(10.0, snr_db / 20.0);
        bubble_percent = 0;
        reset_foe_cfg();
        flag_settle = 200;
        settle_beats = 1000000;
        expected_rotation = -1;
        // Unusable input from the step on for as long as the equalizer may take to move
        // its taps after an oscillator step at full dispersion.
        // quiet following up to 357 MHz
        if (name == "step_quiet") foe_cfg.follow_level = 10'd192;
        if (name == "step_burst") begin
          burst_start = step_beat;
          burst_end = step_beat + 64;
          burst_noise = 4.0 * amplitude;
        end
      end
      "capture": begin
        // value is the offset in cycles per symbol, every foe field at its reset value
        freq_a = value;
        freq_b = value;
        linewidth = 1.0e-3;
        noise = amplitude / $pow(10.0, snr_db / 20.0);
        bubble_percent = 0;
        reset_foe_cfg();
        settle_beats = 1000000;
        expected_rotation = -1;
      end
      "lock_low": begin
        // value is the offset in cycles per symbol, at the lowest SNR served with every foe
        // field at its reset value. The last 640 beats carry noise alone.
        freq_a = value;
        freq_b = value;
        linewidth = 1.0e-3;
        noise = amplitude / $pow(10.0, LOWEST_SNR_DB / 20.0);
        bubble_percent = 0;
        reset_foe_cfg();
        dark_start = beats - 640;
        if (dark_start <= 0 || dark_start % 16 != 0)
          $fatal(1, "lock_low needs beats a multiple of 16 above 640");
        settle_beats = 1000000;
        expected_rotation = -1;
      end
      "step_large": begin
        // value is the step in cycles per symbol, taken symmetrically about zero
        freq_a = -value / 2.0;
        freq_b = value / 2.0;
        step_beat = 1600;
        linewidth = 1.0e-3;
        noise = amplitude / $pow(10.0, snr_db / 20.0);
        bubble_percent = 0;
        reset_foe_cfg();
        settle_beats = 1000000;
        expected_rotation = -1;
      end
      "step_sweep": begin
        // value is the step in cycles per symbol, taken symmetrically about zero, at the
        // targets' operating point
        freq_a = -value / 2.0;
        freq_b = value / 2.0;
        step_beat = 2300;
        step_lane = $urandom % LANES;
        linewidth = 1.0e-3;
        noise = amplitude / $pow(10.0, snr_db / 20.0);
        reset_foe_cfg();
        flag_settle = 2000;
        settle_beats = 1000000;
        expected_rotation = -1;
      end
      "slip_probe": begin
        // value is the step in cycles per symbol, from zero, at the targets' operating point
        freq_b = value;
        step_beat = beats / 2;
        linewidth = 1.0e-3;
        noise = amplitude / $pow(10.0, snr_db / 20.0);
        bubble_percent = 0;
        reset_foe_cfg();
        flag_settle = 300;
        settle_beats = 1000000;
        expected_rotation = -1;
      end
      "step_cost": begin
        // value is the step in cycles per symbol, from zero, at the targets' operating point
        freq_b = value;
        step_beat = 1000;
        linewidth = 1.0e-3;
        noise = amplitude / $pow(10.0, snr_db / 20.0);
        bubble_percent = 0;
        reset_foe_cfg();
        flag_settle = 300;
        settle_beats = 1000000;
        expected_rotation = -1;
      end
      "restart_flag": begin
        freq_a = 0.05;
        freq_b = -0.1;
        step_beat = 2400;
        noise = 40.0;
        restarts = 3;
        burst_start = 1700;
        burst_end = 1860;  // longer than the eight blocks that lose the lock
        burst_noise = 260.0;
        settle_beats = 1000000;
        expected_rotation = -1;
      end
      "aposteriori_reset_short": begin
        freq_a = 0.06;
        freq_b = 0.06;
        foe_cfg.aposteriori = 1'b1;
        noise = 40.0;
        resets = 1;
        short_reset = 320;
        settle_beats = 1000000;
        expected_rotation = -1;
      end
      "slips": begin
        // value is the SNR in dB, with the laser linewidth at 1e-3 of the symbol rate
        freq_a = 0.02;
        freq_b = 0.02;
        linewidth = 1.0e-3;
        noise = amplitude / $pow(10.0, value / 20.0);
        bubble_percent = 0;
        settle_beats = 1000000;
        expected_rotation = -1;
      end
      "reset": begin
        freq_a = 0.03;
        freq_b = 0.03;
        noise = 30.0;
        resets = 3;
        restarts = 3;
        settle_beats = 1000000;
        expected_rotation = -1;
      end
      default: $fatal(1, "unknown scenario %s", name);
    endcase
  endfunction

  task automatic run_segment(input string name, input real value);
    int reset_at  [$];
    int restart_at[$];
    configure(name, value);
    for (int k = 0; k < resets; k++) reset_at.push_back(300 + k * (beats - 400) / (resets + 1));
    // One feedback beat short of a full block is back when the reset comes, so the
    // feedback block position is 15 in the reset clock.
    if (short_reset >= 0) reset_at[0] = short_reset;
    for (int k = 0; k < restarts; k++)
      restart_at.push_back(450 + k * (beats - 500) / (restarts + 1));
    if (name == "restart_flag") restart_at = '{500, 900, 1300};

    model.foe_cfg = foe_cfg;
    model.unwrap_cfg = unwrap_cfg;
    model.reset();
    rotation = '{-1, -1};
    step_flag_beat = -1;
    carrier = 0.0;
    symbol_errors = 0;
    symbols_checked = 0;
    sign_errors = 0;
    step_flags_before = 0;
    max_freq = 0;
    bound_pulses = 0;
    lock_lost_pulses = 0;
    restart_beats.delete();
    restart_flagged = 0;
    restart_cleared = 0;
    restart_clear = '{default: 1'b0};
    unflagged_off = 0;
    off_last = 0;
    flag_last = -1;
    settled_beat = -1;
    flags_after_settle = 0;
    late_beats = 0;
    off_beats = 0;
    off_unflagged = 0;
    off_first_unflagged = -1;
    beat_rotation = '{-1, -1};
    rotation_changes = '{0, 0, 0};
    beat_flag = new[beats];
    beat_event = new[beats];
    uncovered = 0;
    tail_changes = 0;
    model.bound_restarts = 0;
    model.lock_losses = 0;
    model.high_blocks = 0;
    checked_foe = 0;
    checked_cpe = 0;
    checked_unwrap = 0;
    checked_fb = 0;
    foe_last_beat = -1;
    lock_beat = -1;
    lost_beat = -1;
    relocked = 1'b0;
    dark_error = -1;
    foe_in_cycle.delete();
    cpe_in_cycle.delete();
    unwrap_in_cycle.delete();
    fb_in_cycle.delete();
    fb_expected.delete();
    tx_quadrant.delete();
    tx_index.delete();
    foe_beat_number.delete();

    rst_n = 1'b0;
    restart = 1'b0;
    in_valid = 1'b0;
    in_tag = '0;
    in_x = '0;
    in_y = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    beat_number = 0;
    while (beat_number < beats) begin
      restart  = 1'b0;
      in_valid = 1'b0;

      if (reset_at.size() > 0 && beat_number == reset_at[0]) begin
        void'(reset_at.pop_front());
        if (beat_number == short_reset) repeat (40) tick();
        rst_n = 1'b0;
        model.reset();
        foe_in_cycle.delete();
        cpe_in_cycle.delete();
        unwrap_in_cycle.delete();
        fb_in_cycle.delete();
        fb_expected.delete();
        tx_quadrant.delete();
        tx_index.delete();
        foe_beat_number.delete();
        repeat (beat_number == short_reset ? 1 : 1 + $urandom % 3) tick();
        rst_n = 1'b1;
      end

      if ($urandom % 100 >= bubble_percent) begin
        int re[2][], im[2][];
        quads_t quads;
        make_beat(re, im, quads);
        in_valid = 1'b1;
        for (int l = 0; l < LANES; l++) begin
          in_x[l].re = EQ_W'(re[0][l]);
          in_x[l].im = EQ_W'(im[0][l]);
          in_y[l].re = EQ_W'(re[1][l]);
          in_y[l].im = EQ_W'(im[1][l]);
        end
        tx_quadrant.push_back(quads);
        tx_index.push_back(beat_number);
        foe_beat_number.push_back(beat_number);
        foe_in_cycle.push_back(cycle);
        model.foe_beat(int'(in_tag), re, im);
        beat_number++;
        if (restart_at.size() > 0 && beat_number >= restart_at[0]) begin
          void'(restart_at.pop_front());
          restart = 1'b1;
          model.restart();
          restart_beats.push_back(beat_number);
        end
        tick();
        in_tag = in_tag + 1'b1;
      end else begin
        tick();
        // a run of bubbles now and then
        if ($urandom % 8 == 0) repeat ($urandom % 6) tick();
      end
      if (cycle > 20 * beats + 1000) $fatal(1, "watchdog expired");
    end

    in_valid = 1'b0;
    restart  = 1'b0;
    repeat (40) tick();
    // the last AHEAD beats stay in cpe until more arrive
    if (model.foe_out.size() != 0 || model.cpe_out.size() != 0 || model.unwrap_out.size() != 0
        || model.held.size() != AHEAD)
      fail($sformatf(
           "beats left over: foe %0d cpe %0d unwrap %0d held %0d",
           model.foe_out.size(),
           model.cpe_out.size(),
           model.unwrap_out.size(),
           model.held.size()
           ));

    // SCENARIO RESULTS
    $display("segment %s %0.3f lanes %0d: foe %0d cpe %0d unwrap %0d feedback %0d beats checked",
             name, value, LANES, checked_foe, checked_cpe, checked_unwrap, checked_fb);
    $display("final estimate %0d (status %0d), target %0d, max |freq| %0d, bound restarts %0d",
             int'(foe_side.freq), int'(foe_status.freq), $rtoi(freq_b * 65536.0), max_freq,
             bound_pulses);
    $display("rotation %0d %0d, symbol errors %0d of %0d, LLR sign errors %0d, lock %0d, scale %0d",
             rotation[0], rotation[1], symbol_errors, symbols_checked, sign_errors,
             foe_status.lock, unwrap_status.snr_scale);
    if (checked_unwrap < beats / 2) fail("too few beats checked");
    if (sign_errors != 0) fail("LLR signs disagree with decisions");
    if (bound_pulses != model.bound_restarts) fail("bound restart count differs from reference");
    if (foe_status.lock != model.lock) fail("lock state differs from reference");
    // a reset may cut a pulse still in the pipeline, so pulses are compared without resets
    if (resets == 0 && lock_lost_pulses != model.lock_losses)
      fail($sformatf("%0d lock_lost pulses, reference %0d", lock_lost_pulses, model.lock_losses));
    case (name)
      "phase", "phase_any": begin
        if (symbol_errors != 0) fail("decision errors without noise");
        if (expected_rotation >= 0 && (rotation[0] != expected_rotation || rotation[1] != expected_rotation))
          fail("decisions rotated");
      end
      "if", "aposteriori", "step": begin
        int target, error_units;
        target = $rtoi(freq_b * 65536.0);
        error_units = foe_status.freq - target;
        if (error_units < 0) error_units = -error_units;
        if (error_units > 120) fail("estimate not captured");
        if (symbol_errors * 1000 > symbols_checked) fail("symbol error rate above 1e-3");
        if (name == "step") begin
          if (bound_pulses == 0) fail("no bound restart after the step");
          if (step_flag_beat < step_beat || step_flag_beat > step_beat + 2)
            fail($sformatf("step flag first at beat %0d, step at %0d", step_flag_beat, step_beat));
          if (step_flags_before != 0) fail("step flag raised before the step");
        end
      end
      "restart_flag": begin
        $display("restarts %0d, flagged after %0d, flag cleared after %0d, lock_lost %0d",
                 restart_beats.size(), restart_flagged, restart_cleared, lock_lost_pulses);
        $display("unflagged beats off by more than the fast threshold %0d", unflagged_off);
        if (restart_flagged != restart_beats.size()) fail("restart without a flagged beat");
        if (restart_cleared != restart_beats.size()) fail("flag never cleared after a restart");
        if (unflagged_off != 0) fail("unflagged beats with a wrong estimate");
        if (bound_pulses == 0) fail("no bound restart after the step");
        if (lock_lost_pulses < 2) fail("lock loss by the detector and by the bound not both seen");
      end
      "step_small": begin
        $display("estimate within the fast threshold of the new offset from beat %0d on",
                 off_last + 1);
        $display("settled from beat %0d, %0d flagged beats after it, last flagged beat %0d",
                 settled_beat, flags_after_settle, flag_last);
        check_followed();
        check_cover();
        $display("flag from beat %0d to %0d, %0d rises in it, %0d later, %0d changes outside the erasure",
                 step_flag_beat, episode_end, flag_rises() - later_rises(), later_rises(), uncovered);
        if (step_flag_beat < step_beat || step_flag_beat > step_beat + FOLLOW_LATENCY)
          fail("followed step not flagged within the stated latency");
        if (episode_end < off_last) fail("flag dropped before the estimate was followed");
        if (episode_end - step_beat > 608) fail("flag held after the estimate was followed");
        if (uncovered != 0) fail("rotation changes left outside the erasure");
        if (bound_pulses != 0) fail("bound restart on a step inside the range");
        if (lock_lost_pulses != 0) fail("lock lost on a followed step");
        if (foe_status.lock != 1'b1) fail("foe unlocked at the end");
      end
      // With follow_level set, a step below it is followed without a flag, and one above
      // it is flagged as at the reset configuration.
      "step_quiet": begin
        bit quiet;
        quiet = $rtoi((value < 0.0 ? -value : value) * 16384.0) <= int'(foe_cfg.follow_level);
        check_cover();
        $display("estimate within the fast threshold of the new offset from beat %0d on, last flagged beat %0d, %0d rotation changes in the 400 beats after the step",
                 off_last + 1, flag_last, rotation_changes[1]);
        check_followed();
        if (quiet && step_flag_beat >= 0)
          fail($sformatf("step below follow_level flagged at beat %0d", step_flag_beat));
        if (!quiet && (step_flag_beat < step_beat || step_flag_beat > step_beat + FOLLOW_LATENCY))
          fail("step above follow_level not flagged within the stated latency");
        if (!quiet && uncovered != 0) fail("rotation changes left outside the erasure");
        if (bound_pulses != 0) fail("bound restart on a step inside the range");
        if (lock_lost_pulses != 0) fail("lock lost on a followed step");
        if (foe_status.lock != 1'b1) fail("foe unlocked at the end");
      end
      "step_burst": begin
        $display("estimate within the fast threshold of the new offset from beat %0d on, lock_lost %0d, burst above lock_off in %0d blocks",
                 off_last + 1, lock_lost_pulses, model.high_blocks);
        if (model.high_blocks < 3) fail("burst not above lock_off for three blocks");
        if (lock_lost_pulses != 0) fail("lock lost on a followed step with a burst");
        if (bound_pulses != 0) fail("bound restart on a step inside the range");
        if (step_flag_beat < step_beat || step_flag_beat > step_beat + FOLLOW_LATENCY)
          fail("followed step not flagged within the stated latency");
        if (off_last + 1 - step_beat > 384)
          fail($sformatf("step followed %0d beats after it, more than 24 blocks",
                         off_last + 1 - step_beat));
        if (foe_status.lock != 1'b1) fail("foe unlocked at the end");
      end
      "capture": begin
        int target, error_units;
        target = $rtoi(freq_b * 65536.0);
        error_units = foe_status.freq - target;
        if (error_units < 0) error_units = -error_units;
        $display("settled from beat %0d, %0d flagged beats after it", settled_beat,
                 flags_after_settle);
        if (settled_beat < 0) fail("estimate never settled");
        if (flags_after_settle != 0) fail("step flag raised after the estimate settled");
        if (error_units > 4 * int'(foe_cfg.fast_thresh)) fail("estimate not captured");
        if (bound_pulses != 0) fail("bound restart during capture");
        if (foe_status.lock != 1'b1) fail("foe unlocked at the end");
      end
      // The lock comes with the first or second block after the estimate settles, and
      // noise alone unlocks at its eighth block in a row and never locks again.
      "lock_low": begin
        int loss;
        loss = lost_beat - (dark_start + 127);
        $display("settled from beat %0d, locked at beat %0d, dark from beat %0d, lost at beat %0d (%0d after the eighth dark block), relocked %0b",
                 settled_beat, lock_beat, dark_start, lost_beat, loss, relocked);
        if (settled_beat < 0) fail("estimate never settled");
        if (dark_error < 0 || dark_error > 4 * int'(foe_cfg.fast_thresh))
          fail("estimate not captured before the dark");
        if (lock_beat < 0) fail("no lock");
        else if (lock_beat - settled_beat > 40)
          fail($sformatf("lock %0d beats after the estimate settled, more than two blocks",
                         lock_beat - settled_beat));
        if (lost_beat >= 0 && lost_beat < dark_start) fail("lock lost with the signal present");
        else if (lost_beat < 0) fail("lock kept on noise alone");
        else if (loss < 0 || loss > 24) fail("lock not lost at the eighth block of noise alone");
        if (relocked) fail("lock on noise alone");
        if (bound_pulses != 0) fail("bound restart during the scenario");
      end
      "step_large": begin
        int target, error_units;
        target = $rtoi(freq_b * 65536.0);
        error_units = foe_status.freq - target;
        if (error_units < 0) error_units = -error_units;
        $display("step flag first at beat %0d (step at %0d), %0d unflagged beats off before it",
                 step_flag_beat, step_beat, late_beats);
        $display("last flagged beat %0d, unflagged beats off by more than the fast threshold %0d",
                 flag_last, unflagged_off);
        if (settled_beat < 0 || settled_beat >= step_beat)
          fail("estimate not settled before the step");
        if (flags_after_settle != 0) fail("step flag raised before the step");
        if (step_flag_beat < 0 || step_flag_beat >= step_beat + 48)
          fail("step not flagged within three blocks");
        if (unflagged_off != 0) fail("unflagged beats with a wrong estimate after the flag");
        if (flag_last >= beats - 100) fail("step flag still raised at the end");
        if (error_units > 4 * int'(foe_cfg.fast_thresh)) fail("estimate not captured");
        if (foe_status.lock != 1'b1) fail("foe unlocked at the end");
      end
      "step_sweep": begin
        int target, error_units, latency;
        bit followed;
        target = $rtoi(freq_b * 65536.0);
        error_units = foe_status.freq - target;
        if (error_units < 0) error_units = -error_units;
        followed = value * 30500.0 < 700.0 && value * 30500.0 > -700.0;
        latency = step_flag_beat < 0 ? -1 : step_flag_beat - step_beat;
        $display("step %0.0f MHz at beat %0d lane %0d: flag latency %0d beats (stated %0d)",
                 value * 30500.0, step_beat, step_lane, latency,
                 followed ? FOLLOW_LATENCY : stated_latency);
        $display("off beats %0d, unflagged after the stated latency %0d (first %0d), last flagged %0d",
                 off_beats, off_unflagged, off_first_unflagged, flag_last);
        check_cover();
        $display("flag episode to beat %0d, %0d rises after it, %0d rotation changes or off beats outside the erasure, %0d after it",
                 episode_end, later_rises(), uncovered, tail_changes);
        if (settled_beat < 0 || settled_beat > flag_settle)
          fail("estimate not settled before the step");
        if (step_flags_before != 0) fail("step flag raised before the step");
        if (followed && (latency < 0 || latency > FOLLOW_LATENCY))
          fail($sformatf("followed step flag latency %0d beats, stated %0d", latency,
                         FOLLOW_LATENCY));
        if (!followed && (latency < 0 || latency > stated_latency))
          fail($sformatf("flag latency %0d beats above the stated %0d", latency, stated_latency));
        if (off_unflagged != 0) fail("beats off the followed rotation left unflagged");
        if (uncovered != 0) fail("rotation changes left outside the erasure");
        if (flag_last >= beats - 100) fail("step flag still raised at the end");
        if (error_units > 4 * int'(foe_cfg.fast_thresh)) fail("estimate not captured");
      end
      "slip_probe": begin
        $display("rotation changes: %0d in %0d beats before the step, %0d in the 400 after it, %0d in %0d later",
                 rotation_changes[0], step_beat - flag_settle, rotation_changes[1],
                 rotation_changes[2], beats - step_beat - 400);
        check_cover();
        $display("off beats %0d, flag from beat %0d to %0d, %0d rises after it", off_beats,
                 step_flag_beat, episode_end, later_rises());
        $display("%0d rotation changes outside the erasure, %0d in %0d beats after the episode",
                 uncovered, tail_changes, beats - episode_end - 1);
        if (settled_beat < 0 || settled_beat > flag_settle)
          fail("estimate not settled before the step");
        if (flags_after_settle != 0) fail("step flag raised before the step");
        if (step_flag_beat < step_beat || step_flag_beat > step_beat + FOLLOW_LATENCY)
          fail("followed step not flagged within the stated latency");
        if (uncovered != 0) fail("rotation changes left outside the erasure");
        if (off_beats != 0) fail("beats off the followed rotation");
        if (bound_pulses != 0) fail("bound restart on a step inside the range");
        if (lock_lost_pulses != 0) fail("lock lost on a followed step");
      end
      "fast": begin
        int target, error_units;
        target = $rtoi(freq_b * 65536.0);
        error_units = foe_status.freq - target;
        if (error_units < 0) error_units = -error_units;
        if (error_units > 128 * 4 + 64) fail("fast mode did not reach the threshold");
      end
      "step_cost": begin
        int target, error_units, latency, span;
        bit followed;
        target = $rtoi(freq_b * 65536.0);
        error_units = foe_status.freq - target;
        if (error_units < 0) error_units = -error_units;
        followed = value * 30500.0 < 700.0 && value * 30500.0 > -700.0;
        latency = step_flag_beat < 0 ? -1 : step_flag_beat - step_beat;
        check_cover();
        span = episode_end < step_flag_beat ? 0 : episode_end - step_flag_beat + 1;
        $display(
            "step cost %0.0f MHz: flag latency %0d beats, flagged span %0d beats, %0d erased symbols per polarization with the reach of %0d beats",
            value * 30500.0, latency, span, (span + REACH) * LANES, REACH);
        $display(
            "off beats %0d, unflagged after the stated latency %0d, %0d rotation changes outside the erasure, %0d rises after the episode, lock_lost %0d",
            off_beats, off_unflagged, uncovered, later_rises(), lock_lost_pulses);
        if (settled_beat < 0 || settled_beat > flag_settle)
          fail("estimate not settled before the step");
        if (step_flags_before != 0) fail("step flag raised before the step");
        if (followed && (latency < 0 || latency > FOLLOW_LATENCY))
          fail($sformatf("followed step flag latency %0d beats, stated %0d", latency,
                         FOLLOW_LATENCY));
        if (!followed && (latency < 0 || latency > stated_latency))
          fail($sformatf("flag latency %0d beats above the stated %0d", latency, stated_latency));
        if (span == 0) fail("no flag episode seen at the unwrap output");
        if (off_unflagged != 0) fail("beats off the followed rotation left unflagged");
        if (uncovered != 0) fail("rotation changes left outside the erasure");
        if (bound_pulses != 0) fail("bound restart on a step inside the range");
        if (flag_last >= beats - 100) fail("step flag still raised at the end");
        if (error_units > 4 * int'(foe_cfg.fast_thresh)) fail("estimate not captured");
      end
      default: ;
    endcase
  endtask

  initial begin
    string names [$];
    real   values[$];
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "phases";
    if (!$value$plusargs("beats=%d", beats)) beats = 2000;
    case (scenario)
      "phases": begin
        names  = '{"phase", "phase", "phase_any", "phase"};
        values = '{0.0, 22.5, -22.5, 45.0};
      end
      "if": begin
        names  = '{"if", "if"};
        values = '{0.115, -0.115};
      end
      "slips": begin
        names  = '{"slips", "slips"};
        values = '{12.0, 14.0};
      end
      "step_small": begin
        names  = '{"step_small", "step_small"};
        values = '{300.0 / 30500.0, -300.0 / 30500.0};
      end
      "step_quiet": begin
        names  = '{"step_quiet", "step_quiet", "step_quiet", "step_quiet"};
        values = '{300.0 / 30500.0, -300.0 / 30500.0, 500.0 / 30500.0, -500.0 / 30500.0};
      end
      "step_burst": begin
        names  = '{"step_burst", "step_burst"};
        values = '{300.0 / 30500.0, -300.0 / 30500.0};
      end
      "capture": begin
        names  = '{"capture", "capture", "capture"};
        values = '{200.0 / 30500.0, 3500.0 / 30500.0, -3500.0 / 30500.0};
      end
      "step_sweep": begin
        // 0.3, 1, 2, 3.5, 5 and 7 GHz, up and down
        real sizes[6] = '{300.0, 1000.0, 2000.0, 3500.0, 5000.0, 7000.0};
        foreach (sizes[k]) begin
          names.push_back("step_sweep");
          values.push_back(sizes[k] / 30500.0);
          names.push_back("step_sweep");
          values.push_back(-sizes[k] / 30500.0);
        end
      end
      "slip_probe": begin
        real size;
        if (!$value$plusargs("step_mhz=%f", size)) size = 300.0;
        names  = '{"slip_probe", "slip_probe"};
        values = '{size / 30500.0, -size / 30500.0};
      end
      "step_cost": begin
        // steps above 300 MHz from zero, up and down
        real sizes[6] = '{500.0, 700.0, 1000.0, 1500.0, 2000.0, 3000.0};
        foreach (sizes[k]) begin
          names.push_back("step_cost");
          values.push_back(sizes[k] / 30500.0);
          names.push_back("step_cost");
          values.push_back(-sizes[k] / 30500.0);
        end
      end
      "lock_low": begin
        names  = '{"lock_low", "lock_low"};
        values = '{1000.0 / 30500.0, -700.0 / 30500.0};
      end
      "step_large": begin
        // above the beat level, between the two levels, and a step across the whole range
        // whose alias lies inside it
        names  = '{"step_large", "step_large", "step_large"};
        values = '{2500.0 / 30500.0, -1000.0 / 30500.0, 7000.0 / 30500.0};
      end
      default: begin
        names  = '{scenario};
        values = '{0.0};
      end
    endcase
    // latency of the step detector stated in the specification, in beats
    stated_latency = LANES == 16 ? 12 : LANES == 80 ? 6 : -1;
    if ((scenario == "step_sweep" || scenario == "step_cost") && stated_latency < 0) $fatal(1, "no stated latency at %0d lanes", LANES);
    errors = 0;
    model  = new(LANES);
    @(negedge clk);
    foreach (names[k]) begin
      string file;
      dump = 0;
      if ($value$plusargs("dump=%s", file)) begin
        dump = $fopen($sformatf("%s_%0d.txt", file, k), "w");
        if (dump == 0) $fatal(1, "cannot open %s", file);
      end
      run_segment(names[k], values[k]);
      if (dump != 0) $fclose(dump);
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
