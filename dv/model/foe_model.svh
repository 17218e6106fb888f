class foe_model #(
    int LANES = 16
);
  typedef struct packed {
    beat_side_t side;
    polar_t [LANES-1:0] x;
    polar_t [LANES-1:0] y;
  } beat_t;

  typedef struct packed {
    logic  valid;
    beat_t beat;
  } item_t;

  localparam int BLOCK_BEATS = 16;
  localparam int TERMS = 2 * BLOCK_BEATS * LANES;
  localparam int RS = 16 + $clog2(TERMS);
  localparam longint RECIPROCAL = ((64'sd1 <<< RS) + TERMS / 2) / TERMS;
  localparam longint EST_LIMIT = longint'(FREQ_LIMIT) * 256;
  localparam int DETECT_BEATS = (128 + LANES - 1) / LANES;  // window W of the step detector
  localparam int DETECT_DELAY = 4;
  localparam int DETECT_IN_W = 16;  // wide enough that no window sum wraps in the CORDIC

  typedef struct {
    int unsigned block;  // block whose first beat takes the update
    longint measurement;
  } pending_t;

  typedef struct {
    int unsigned generation;
    int unsigned block;
    int unsigned position;
  } fb_expect_t;

  foe_cfg_t cfg;
  bit aposteriori;

  // ESTIMATOR STATE
  longint est;
  int unsigned bound_count;
  int unsigned count;  // accepted beats since reset or restart
  int unsigned generation;  // restarts so far
  longint sum_delta;
  longint sum_abs;
  longint sum_post;
  pending_t pending[$];
  fb_expect_t fb_expect[$];
  bit lock;
  int unsigned loss_count;  // blocks in a row above lock_off while locked
  bit settling;
  int unsigned settle_count;  // updates in a row at normal gain inside the bound while settling

  // PREDECESSORS
  bit has_pred;
  bit has_fb_pred;
  int unsigned pred_psi[2];
  int unsigned pred_coarse[2];
  int unsigned pred_theta[2];

  // STEP DETECTOR
  longint window_c[$];  // beat sums of the window
  longint window_s[$];
  int unsigned window_angle[$];  // a of the beats whose decision is still to come
  bit detect_hits[$];  // hits of the latest W beats
  int unsigned detector_flags;  // beats flagged by the detector

  // EVENTS
  int unsigned lock_lost_events;
  int unsigned bound_restarts;
  int unsigned lock_found_events;
  int unsigned fast_updates;
  int unsigned step_detections;  // updates above the step level after the estimate settled

  beat_t out_q[$];
  item_t next_q[$];

  function new(foe_cfg_t foe_cfg);
    cfg = foe_cfg;
    reset();
  endfunction

  function void reset();
    has_pred = 1'b0;
    has_fb_pred = 1'b0;
    pred_psi = '{0, 0};
    pred_coarse = '{0, 0};
    pred_theta = '{0, 0};
    fb_expect.delete();
    window_c.delete();
    window_s.delete();
    window_angle.delete();
    detect_hits.delete();
    detector_flags = 0;
    generation = 0;
    lock_lost_events = 0;
    lock_found_events = 0;
    bound_restarts = 0;
    fast_updates = 0;
    step_detections = 0;
    lock = 1'b0;
    restart_state();
    out_q.delete();
    next_q.delete();
  endfunction

  function void restart_state();
    aposteriori = cfg.aposteriori;
    est = 0;
    bound_count = 0;
    count = 0;
    sum_delta = 0;
    sum_abs = 0;
    sum_post = 0;
    pending.delete();
    lock = 1'b0;
    loss_count = 0;
    settling = 1'b1;
    settle_count = 0;
    generation++;
  endfunction

  // i_restart in the clock after the last beat pushed
  function void restart();
    restart_state();
  endfunction

  function longint mean(longint sum);
    return (sum * RECIPROCAL + (64'sd1 <<< (RS - 9))) >>> (RS - 8);
  endfunction

  // UPDATE AT A BLOCK START
  function void block_start(int unsigned block);
    longint difference, next_est;
    int unsigned shift;
    bit at_bound;
    bit fast;
    bit step;
    if (pending.size() == 0 || pending[0].block != block) return;
    difference = pending[0].measurement - est;
    void'(pending.pop_front());
    fast  = abs_value(difference) > longint'(cfg.fast_thresh) * 1024 ||
        (settling && abs_value(difference) > longint'(cfg.fast_thresh) * 512);
    step  = abs_value(difference) > 3 * longint'(cfg.step_thresh) * 512;
    shift = fast ? cfg.m_fast : cfg.m;
    if (fast) fast_updates++;
    next_est = est + (difference >>> shift);
    if (next_est > EST_LIMIT) next_est = EST_LIMIT;
    if (next_est < -EST_LIMIT) next_est = -EST_LIMIT;
    at_bound = abs_value(next_est) == EST_LIMIT;
    bound_count = at_bound ? bound_count + 1 : 0;
    if (at_bound && cfg.bound_updates != 0 && bound_count >= cfg.bound_updates) begin
      if (lock) lock_lost_events++;
      bound_restarts++;
      restart_state();
      return;
    end
    est = next_est;

    // An update above the step level keeps the estimate settling whatever its gain and
    // counts towards neither of the two updates that end it.
    if (step && !settling) step_detections++;
    if (step) begin
      settling = 1'b1;
      settle_count = 0;
    end else if (settling) begin
      settle_count = (!fast && !at_bound) ? settle_count + 1 : 0;
      if (settle_count == 2) begin
        settling = 1'b0;
        settle_count = 0;
      end
    end
  endfunction

  // STEP DETECTOR
  function automatic longint detector_term(longint j);
    return longint'(int'(15.0 * $cos(2.0 * 3.14159265358979323846 * real'(j) / 64.0)));
  endfunction

  // Decision for a beat with freq w, from the window of the beat four before it
  function bit detect(longint sum_c, longint sum_s, longint w);
    longint c, s, r;
    bit hit, flagged;
    polar_result_t polar;
    window_c.push_back(sum_c);
    window_s.push_back(sum_s);
    if (window_c.size() > DETECT_BEATS) begin
      void'(window_c.pop_front());
      void'(window_s.pop_front());
    end
    c = 0;
    s = 0;
    foreach (window_c[i]) begin
      c += window_c[i];
      s += window_s[i];
    end
    polar = cordic_vector(c, s, DETECT_IN_W);
    window_angle.push_back(polar.z6);
    hit = 1'b0;
    if (window_angle.size() > DETECT_DELAY) begin
      r   = modulo(longint'(window_angle.pop_front()) - w + 8192, 16384) - 8192;
      hit = abs_value(r) > 24 * longint'(cfg.step_thresh) || abs_value(w + r) > FREQ_LIMIT;
    end
    detect_hits.push_back(hit);
    if (detect_hits.size() > DETECT_BEATS) void'(detect_hits.pop_front());
    flagged = 1'b0;
    foreach (detect_hits[i]) if (detect_hits[i]) flagged = 1'b1;
    if (flagged) detector_flags++;
    return flagged;
  endfunction

  // BEAT
  function void push_beat(tag_t tag, eq_sample_t [LANES-1:0] x, eq_sample_t [LANES-1:0] y,
                          move_t move = '0);
    beat_t beat;
    polar_result_t polar;
    longint w, w8, delta, coarse_sum, beat_sum, beat_abs, jump, term_c, term_s;
    int unsigned position;

    if (count % BLOCK_BEATS == 0) block_start(count / BLOCK_BEATS);
    position = count % BLOCK_BEATS;
    w = est >>> 8;
    w8 = (w + 128) >>> 8;
    coarse_sum = 0;
    beat_sum = 0;
    beat_abs = 0;
    term_c = 0;
    term_s = 0;

    for (int pol = 0; pol < 2; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        eq_sample_t sample;
        polar_t symbol;
        sample = pol == 0 ? x[lane] : y[lane];
        polar = cordic_vector(longint'(sample.re), longint'(sample.im), EQ_W);
        symbol.psi = angle_t'(polar.angle);
        symbol.mag = mag_t'(polar.mag);
        if (pol == 0) beat.x[lane] = symbol;
        else beat.y[lane] = symbol;

        if (lane == 0 && !has_pred) begin
          delta = 0;
          jump  = 0;
        end else begin
          jump = modulo(longint'(polar.coarse) - longint'(pred_coarse[pol]), 64);
          delta = modulo(64 * (longint'(polar.angle) - longint'(pred_psi[pol])) - w + 8192, 16384) -
              8192;
          coarse_sum += modulo(
              longint'(polar.coarse) - longint'(pred_coarse[pol]) - w8 + 32, 64
          ) - 32;
        end
        term_c += detector_term(jump);
        term_s += detector_term(modulo(jump - 16, 64));
        beat_sum += delta;
        beat_abs += abs_value(delta);
        pred_psi[pol] = polar.angle;
        pred_coarse[pol] = polar.coarse;
      end
    end
    has_pred = 1'b1;

    beat.side.tag = tag;
    beat.side.move = move;
    beat.side.freq = freq_t'(w);
    beat.side.step = 4 * abs_value(coarse_sum) > longint'(cfg.step_thresh) * 2 * LANES ||
        abs_value(w) == FREQ_LIMIT || settling;
    if (detect(term_c, term_s, w)) beat.side.step = 1'b1;

    // block sums
    sum_delta += beat_sum;
    sum_abs += beat_abs;
    fb_expect.push_back('{generation, count / BLOCK_BEATS, position});
    if (position == BLOCK_BEATS - 1) begin
      if (!aposteriori) pending.push_back('{count / BLOCK_BEATS + 2, 256 * w + mean(sum_delta)});
      if (!lock && sum_abs < longint'(cfg.lock_on) * 2048 * LANES) begin
        lock = 1'b1;
        lock_found_events++;
      end else if (lock && sum_abs > longint'(cfg.lock_off) * 2048 * LANES) begin
        loss_count++;
        if (loss_count == 8) begin
          lock = 1'b0;
          loss_count = 0;
          lock_lost_events++;
        end
      end else begin
        loss_count = 0;
      end
      sum_delta = 0;
      sum_abs   = 0;
    end
    count++;

    out_q.push_back(beat);
    next_q.push_back('{1'b1, beat});
  endfunction

  function void push_bubble();
    next_q.push_back('{1'b0, '0});
  endfunction

  // A-POSTERIORI FEEDBACK
  function void push_fb(fb_sym_t [LANES-1:0] x, fb_sym_t [LANES-1:0] y);
    fb_expect_t owner;
    longint step_sum;
    step_sum = 0;
    for (int pol = 0; pol < 2; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int unsigned theta;
        theta = pol == 0 ? x[lane].theta : y[lane].theta;
        if (lane != 0 || has_fb_pred)
          step_sum += 64 * (modulo(longint'(theta) - longint'(pred_theta[pol]) + 512, 1024) - 512);
        pred_theta[pol] = theta;
      end
    end
    has_fb_pred = 1'b1;
    if (fb_expect.size() == 0) return;
    owner = fb_expect.pop_front();
    if (!aposteriori || owner.generation != generation) return;
    sum_post += step_sum;
    if (owner.position == BLOCK_BEATS - 1) begin
      pending.push_back('{owner.block + 4, mean(sum_post)});
      sum_post = 0;
    end
  endfunction

endclass
