class frame_model #(
    int LANES = 16
);
  typedef unwrap_model#(LANES)::beat_t in_t;

  typedef struct packed {
    sf_index_t index;
    frame_sym_t [LANES-1:0] x;
    frame_sym_t [LANES-1:0] y;
  } beat_t;

  typedef struct packed {
    logic  valid;
    beat_t beat;
  } item_t;

  typedef struct {
    int slip[2];
    int erased[2];
  } counts_t;

  localparam int K = (LANES + 190) / LANES + 6 > 55 ? (LANES + 190) / LANES + 6 : 55;
  localparam int HIT_DELAY = 4;
  localparam int COUNT_DELAY = 2;  // steps from the position search to the slip decisions
  localparam int KNOWN_LEN = HDR_LEN + PILOTS_PER_SF;
  localparam int FRAME_SHIFT_MAX = 5;
  localparam int SHIFT_MAX = LANES < FRAME_SHIFT_MAX ? LANES : FRAME_SHIFT_MAX;  // search offsets
  localparam int OFFSETS = 2 * SHIFT_MAX + 1;
  localparam int MOVE_RUN = 10;  // run at an offset that asks for a move
  localparam int RUN_MAX = 15;
  localparam int DELAY_MAX = 8 + 4 * FRAME_SHIFT_MAX;
  localparam int DELAY_ROOM = 2 * FRAME_SHIFT_MAX;  // delay of the output with the later header end
  localparam int REACH = K - 3;  // beats before a rising mark that are erased
  localparam int TRUST_RUN = 6;  // home run of a reference that sets the trusted one
  localparam int DOUBT_RUN = 3;  // home run that ends a doubt
  localparam int PROBATION = 8;  // decisions after a doubt on which a disagreement doubts again
  localparam int NEAR = 5;  // symbols either side of a reference where a jump stops localization
  localparam int DECIDE_LAG = 5;  // steps from forming an aligned beat to its slip decisions
  localparam int HISTORY_INTERVALS = 128;
  localparam int BOUND_DECISIONS = 7;  // decisions kept for the bound of a realigned move
  localparam int SWITCH_RUN = 3;  // home run set by taking a move
  localparam int RANGES = 2;  // realignment ranges per polarization

  typedef enum int {
    HUNT,
    CONFIRM,
    LOCKED
  } state_e;

  typedef struct {
    bit valid;
    int unsigned t;
    int q;
    int r;
    int c;
  } hit_t;

  typedef struct {hit_t port[2];} hit_pair_t;

  typedef struct {
    soft_sym_t sym;
    bit mark;
  } raw_t;

  typedef struct {
    soft_sym_t sym;
    bit mark;  // step mark
    bit move_mark;  // mark of a move asked for by the position search
    longint seq;
    bit valid;  // taken from a raw position after reset
  } aligned_t;

  typedef struct {
    aligned_t sym[2][LANES];
    int unsigned index;
  } aligned_beat_t;

  typedef struct {
    int unsigned first;  // s of the first symbol erased
    longint beat;  // the aligned beat of the rising mark
  } reach_t;

  typedef struct {
    longint seq[$];
    int unsigned offset[$];
    int min_key;
    int min_offset;
    int min_rel;
    int other_rel;  // smallest rel of the symbols other than the candidate
    int weak_count;
    bit marked;  // a step mark on either polarization, or the mark of a move not realigned
    bit step_marked;  // a step mark on either polarization
    bit jump_head;  // a jump in the first NEAR symbols
    int jump_tail[$];  // offsets of the jumps in the last NEAR symbols
    longint number;  // reference count of the reference that closes it
    int unsigned start;  // s of offset 0
  } interval_t;

  typedef struct {
    longint first;  // aligned sequence numbers of the erased window
    longint last;
  } window_t;

  typedef struct {
    bit valid;
    bit switched;  // the move was taken and its switch position is known
    longint first;  // aligned sequence number of f
    longint last;  // aligned sequence number of a - 1
    int offset;  // d
  } range_t;

  typedef struct {
    int pol;
    int offset;  // d
    int unsigned first;  // s of f
    int unsigned switch_index;  // s of a
    longint bound;  // reference count of B
  } realigned_t;

  typedef struct {
    longint reference;  // reference count of the reference that made the decision
    int home;  // its error at d = 0
    bit marked;  // the interval decided held a step mark
  } history_t;

  frame_cfg_t cfg;

  // KNOWN SYMBOLS
  logic [1:0] known[2][KNOWN_LEN];
  logic [127:0] header_lo[2];
  logic [127:0] header_hi[2];

  // INPUT AND CORRELATION
  longint steps;  // valid beats since reset
  raw_t raw[2][$];  // recent raw symbols per output port
  longint raw_base;  // raw count of raw[*][0]
  logic [127:0] window_lo[2];
  logic [127:0] window_hi[2];
  hit_pair_t hits[$];  // per input beat

  // LOCK MACHINE
  state_e state;
  hit_t kept[2];
  int unsigned expect_t[2];
  int unsigned expect_late;
  int assign_q;
  bit pass[2];
  bit header_ok;
  int unsigned misses;

  // ALIGNMENT
  bit swapped;
  int unsigned delay[2];  // per output port
  int unsigned next_index;
  int skew[2];
  aligned_beat_t aligned[$];
  bit marked_before;  // the aligned beat formed before carries a step mark
  bit rise_seen;  // a rising mark formed in the step before, counted in this one
  reach_t reach_q[$];  // erasures ahead of rising marks still to leave
  longint aligned_count;
  longint aligned_beats;  // aligned beats formed since reset, the first being beat -1

  // SLIP STATE PER TX POLARIZATION
  int accepted[2];
  int e_last[2];
  bit lone[2];
  bit lone_before[2];  // the flag at the decision before
  bit held[2];  // a localized change waits for its third reference
  bit hold[2];  // H of the step erasure
  bit agree[2];  // G, the references at s = 127 and 191 agreed
  interval_t current[2];
  interval_t previous[2];
  interval_t earlier[2];
  logic [2:0] decision[2][longint];  // rotation and erase per aligned symbol

  // ALIGNMENT DOUBT PER TX POLARIZATION
  bit doubt[2];  // Q
  longint trusted[2];  // T, a reference count
  int probation[2];  // P
  longint references[2];  // references seen since reset
  int latest_error[2];  // error of the latest reference at d = 0
  int error_before[2];  // error of the reference before the latest
  bit change_latest[2];  // the latest reference differed from the one before it
  bit change_before[2];
  interval_t decided[2][$];  // recent decided intervals, oldest first

  // RESPONSE MOVES PER OUTPUT PORT
  bit switch_pending[2];
  longint switch_at[2];  // aligned position of the switch
  int unsigned switch_delay[2];
  window_t move_windows[2][$];  // per tx polarization
  longint refused_step;  // step forming the last switch of a move not applied, -1 for none
  bit refused_restart;  // acts as i_restart in the next clock
  int unsigned response_moves;
  int unsigned refused_moves;

  // POSITION SEARCH PER TX POLARIZATION, offset d at index d + SHIFT_MAX
  int search_error[2][OFFSETS];
  int search_run[2][OFFSETS];
  bit move_pending[2];  // from a request until its marked beat reaches the decisions
  bit move_waiting[2];  // asked for, taken by the lock machine in the next clock
  int move_offset[2];
  bit mark_next[2];  // the next aligned beat formed carries a move mark
  int mark_lane[2];  // from this lane on
  int unsigned move_events[2];
  int offset_error[2][OFFSETS];  // errors of the latest reference at every offset
  int request_error[2];  // error at the asked offset of the asking reference
  bit move_predicted[2];  // the move asked for will be taken, judged at the ask

  // SWITCH OF A TAKEN MOVE PER OUTPUT PORT
  bit search_switch[2];  // the next aligned beat switches at switch_lane
  int search_switch_lane[2];
  int unsigned search_old_delay[2];

  // REALIGNMENT PER TX POLARIZATION
  bit realign[2];  // W
  bit move_realigned[2];  // the latest move asked for is realigned
  longint switch_seq[2];  // a of the latest taken move, -1 until it is taken
  range_t ranges[2][RANGES];
  int realign_slot[2];  // range of the latest realigned move
  int realign_entry[2];  // its entry in the log
  history_t history[2][$];
  int unsigned realigned_events[2];
  realigned_t realigned_log[$];  // every realigned move, for the testbench
  aligned_beat_t last_emitted;  // for realigned symbols read from the beat before
  bit emitted_any;

  // OUTPUT STATE
  bit missed;  // N
  bit deliver;
  int unsigned out_index;  // s of lane 0 of the latest output beat

  // EVENTS
  int unsigned lock_found_events, lock_lost_events, pol_same_events;
  // Decisions are counted while locked, because before lock the references are
  // compared at an arbitrary alignment.
  int unsigned slip_events[2];
  int unsigned localized_events[2];
  int unsigned late_events[2];
  int unsigned erased_events[2];
  int unsigned doubt_events[2];  // decisions that raised doubt
  int unsigned undecided;
  longint lock_found_step;  // input beat of the latest lock found
  counts_t step_counts;  // decisions of the beat being pushed
  counts_t counts_q[$];  // per input beat, for the status of the unit
  counts_t counts_wait[$];  // counts of the latest steps, not yet in the status
  int unsigned max_count;  // largest count of one beat on one polarization

  beat_t out_q[$];
  // Per output beat, the lanes whose erasure is the record of their own interval's
  // ordinary decision, for the testbench's release rule of a flag episode
  logic [1:0][LANES-1:0] own_q[$];
  bit own[2][longint];  // aligned symbols erased by their own interval's decision
  logic [1:0][LANES-1:0] own_beat;
  item_t next_q[$];

  function new(frame_cfg_t frame_cfg);
    cfg = frame_cfg;
    for (int pol = 0; pol < 2; pol++) begin
      known_symbols(pol == 0 ? 15'h6E01 : 15'h5EED, known[pol]);
      for (int j = 0; j < HDR_LEN; j++) begin
        header_hi[pol][j] = known[pol][j][1];
        header_lo[pol][j] = known[pol][j][1] ^ known[pol][j][0];
      end
    end
    reset();
  endfunction

  function void clear_interval(ref interval_t interval);
    interval.seq.delete();
    interval.offset.delete();
    interval.min_key = 1 << 9;
    interval.min_offset = 0;
    interval.min_rel = 255;
    interval.other_rel = 255;
    interval.weak_count = 0;
    interval.marked = 1'b0;
    interval.step_marked = 1'b0;
    interval.jump_head = 1'b0;
    interval.jump_tail.delete();
    interval.number = -1;
    interval.start = 0;
  endfunction

  function void reset();
    steps = 0;
    raw_base = 0;
    for (int port = 0; port < 2; port++) begin
      raw[port].delete();
      window_lo[port] = '0;
      window_hi[port] = '0;
      kept[port].valid = 1'b0;
      pass[port] = 1'b0;
      delay[port] = 0;
      skew[port] = 0;
      accepted[port] = 0;
      e_last[port] = 0;
      lone[port] = 1'b0;
      lone_before[port] = 1'b0;
      held[port] = 1'b0;
      clear_interval(current[port]);
      clear_interval(previous[port]);
      clear_interval(earlier[port]);
      decision[port].delete();
      own[port].delete();
      slip_events[port] = 0;
      localized_events[port] = 0;
      late_events[port] = 0;
      erased_events[port] = 0;
      doubt_events[port] = 0;
    end
    hits.delete();
    state = HUNT;
    header_ok = 1'b0;
    misses = 0;
    swapped = 1'b0;
    next_index = 0;
    aligned.delete();
    marked_before = 1'b0;
    rise_seen = 1'b0;
    reach_q.delete();
    aligned_count = 0;
    aligned_beats = 0;
    for (int pol = 0; pol < 2; pol++) begin
      doubt[pol] = 1'b0;
      trusted[pol] = 0;
      probation[pol] = 0;
      references[pol] = 0;
      latest_error[pol] = 0;
      error_before[pol] = 0;
      change_latest[pol] = 1'b0;
      change_before[pol] = 1'b0;
      decided[pol].delete();
      switch_pending[pol] = 1'b0;
      switch_at[pol] = 0;
      switch_delay[pol] = 0;
      move_windows[pol].delete();
      hold[pol] = 1'b0;
      agree[pol] = 1'b0;
      search_error[pol] = '{default: 0};
      search_run[pol] = '{default: 0};
      move_pending[pol] = 1'b0;
      move_waiting[pol] = 1'b0;
      move_offset[pol] = 0;
      mark_next[pol] = 1'b0;
      mark_lane[pol] = 0;
      move_events[pol] = 0;
      offset_error[pol] = '{default: 0};
      request_error[pol] = 0;
      move_predicted[pol] = 1'b0;
      search_switch[pol] = 1'b0;
      search_switch_lane[pol] = 0;
      search_old_delay[pol] = 0;
      realign[pol] = 1'b0;
      move_realigned[pol] = 1'b0;
      switch_seq[pol] = -1;
      for (int i = 0; i < RANGES; i++) ranges[pol][i] = '{default: 0};
      realign_slot[pol] = 0;
      realign_entry[pol] = 0;
      history[pol].delete();
      realigned_events[pol] = 0;
    end
    realigned_log.delete();
    emitted_any = 1'b0;
    refused_step = -1;
    refused_restart = 1'b0;
    response_moves = 0;
    refused_moves = 0;
    missed = 1'b0;
    deliver = 1'b0;
    out_index = 0;
    lock_found_events = 0;
    lock_lost_events = 0;
    pol_same_events = 0;
    undecided = 0;
    lock_found_step = -1;
    step_counts = '{'{0, 0}, '{0, 0}};
    counts_q.delete();
    counts_wait.delete();
    max_count = 0;
    out_q.delete();
    own_q.delete();
    next_q.delete();
  endfunction

  function automatic int quadrant(logic [1:0] dec);
    return int'({dec[1], dec[1] ^ dec[0]});
  endfunction

  function automatic int known_index(int unsigned s);
    return s < HDR_LEN ? int'(s) : HDR_LEN + int'((s - HDR_LEN) / PILOT_PERIOD);
  endfunction

  function automatic longint neg(longint v);
    return v > -128 ? -v : 127;
  endfunction

  // HEADER CORRELATION
  function void correlate(int port, soft_sym_t sym, longint t_count, ref hit_t best,
                          input int lane);
    int q_rx_hi, q_rx_lo, c;
    logic [127:0] d_lo, d_hi, borrow;
    int n[4];
    q_rx_hi = quadrant(sym.dec) >> 1;
    q_rx_lo = quadrant(sym.dec) & 1;
    window_lo[port] = (window_lo[port] >> 1) | ({127'b0, 1'(q_rx_lo)} << 127);
    window_hi[port] = (window_hi[port] >> 1) | ({127'b0, 1'(q_rx_hi)} << 127);
    if (t_count < HDR_LEN - 1) return;
    for (int q = 0; q < 2; q++) begin
      d_lo   = window_lo[port] ^ header_lo[q];
      borrow = ~window_lo[port] & header_lo[q];
      d_hi   = window_hi[port] ^ header_hi[q] ^ borrow;
      n[0]   = $countones(~d_hi & ~d_lo);
      n[1]   = $countones(~d_hi & d_lo);
      n[2]   = $countones(d_hi & ~d_lo);
      n[3]   = $countones(d_hi & d_lo);
      for (int r = 0; r < 4; r++) begin
        c = n[r] - n[(r+2)%4];
        if (!best.valid || c > best.c) begin
          best.valid = 1'b1;
          best.c = c;
          best.t = unsigned'(int'(t_count % SF_LEN));
          best.q = q;
          best.r = r;
        end
      end
    end
  endfunction

  // LOCK MACHINE
  function void enter_hunt();
    state = HUNT;
    header_ok = 1'b0;
    kept[0].valid = 1'b0;
    kept[1].valid = 1'b0;
  endfunction

  function void lock_step(hit_pair_t pair, int unsigned p0);
    hit_t hit[2];
    bit fresh;
    int difference;
    bit in_x, in_y, in_late, found;
    hit = pair.port;
    if (state == HUNT) begin
      fresh = 1'b0;
      for (int port = 0; port < 2; port++) begin
        if (kept[port].valid && modulo(longint'(p0) - kept[port].t, SF_LEN) > 8)
          kept[port].valid = 1'b0;
        if (hit[port].valid) begin
          kept[port] = hit[port];
          fresh = 1'b1;
        end
      end
      if (kept[0].valid && kept[1].valid && fresh) begin
        difference = int'(wrap_signed(longint'(kept[1].t) - longint'(kept[0].t), 16));
        if (difference >= -8 && difference <= 8) begin
          if (kept[0].q == kept[1].q) begin
            kept[0].valid = 1'b0;
            kept[1].valid = 1'b0;
            pol_same_events++;
          end else begin
            state = CONFIRM;
            expect_t[0] = kept[0].t;
            expect_t[1] = kept[1].t;
            assign_q = kept[0].q;
            expect_late = difference <= 0 ? expect_t[0] : expect_t[1];
            swapped = assign_q != 0;
            delay[0] = DELAY_ROOM + (difference <= 0 ? 0 : difference);
            delay[1] = DELAY_ROOM + (difference <= 0 ? -difference : 0);
            skew[0] = swapped ? difference : -difference;
            skew[1] = -skew[0];
            next_index = unsigned'(int'(modulo(longint'(p0) + 4 * LANES - expect_late + HDR_LEN -
                                               1 - DELAY_ROOM, SF_LEN)));
          end
        end
      end
      return;
    end

    in_x = modulo(longint'(expect_t[0]) - p0, SF_LEN) < LANES;
    in_y = modulo(longint'(expect_t[1]) - p0, SF_LEN) < LANES;
    in_late = modulo(longint'(expect_late) - p0, SF_LEN) < LANES;
    if (in_x) pass[0] = hit[0].valid && hit[0].t == expect_t[0] && hit[0].q == assign_q;
    if (in_y) pass[1] = hit[1].valid && hit[1].t == expect_t[1] && hit[1].q == 1 - assign_q;
    if (!in_late) return;
    found = pass[0] && pass[1];
    header_ok = found;
    if (state == CONFIRM) begin
      if (found) begin
        state  = LOCKED;
        misses = 0;
        lock_found_events++;
        lock_found_step = steps;
      end else begin
        enter_hunt();
      end
    end else if (found) begin
      misses = 0;
    end else begin
      misses++;
      if (misses >= (cfg.miss_limit == 0 ? 1 : cfg.miss_limit)) begin
        enter_hunt();
        lock_lost_events++;
      end
    end
  endfunction

  // i_restart in the clock of the last beat pushed
  function void restart();
    if (state == LOCKED) lock_lost_events++;
    enter_hunt();
  endfunction

  // SLIP DECISIONS
  function automatic bit is_weak(interval_t interval);
    return interval.min_rel < int'(cfg.rel_thresh);
  endfunction

  function automatic bit is_single(interval_t interval);
    return interval.weak_count == 1 && interval.other_rel >= interval.min_rel + int'(cfg.loc_margin);
  endfunction

  function void count_decision(int pol, bit slip, bit whole, bit localized, bit late);
    step_counts.slip[pol] += int'(slip);
    step_counts.erased[pol] += int'(whole);
    if (state != LOCKED) return;
    slip_events[pol] += int'(slip);
    erased_events[pol] += int'(whole);
    localized_events[pol] += int'(localized);
    late_events[pol] += int'(late);
  endfunction

  function void erase_earlier(int pol);
    foreach (earlier[pol].seq[i])
    if (decision[pol].exists(earlier[pol].seq[i])) decision[pol][earlier[pol].seq[i]][2] = 1'b1;
  endfunction

  // First aligned symbol still to leave after the step that decides the references of
  // an aligned beat. The unit decides DECIDE_LAG steps after forming the beat, the
  // model COUNT_DELAY steps after it.
  function automatic longint first_to_leave(longint number);
    return (number + DECIDE_LAG - K + 2) * LANES;
  endfunction

  // A garbled reference erases what is left of the decided intervals after the trusted
  // reference.
  function void erase_trusted(int pol, longint number, longint last);
    foreach (decided[pol][i])
    if (decided[pol][i].number > trusted[pol] && decided[pol][i].number < last)
      foreach (decided[pol][i].seq[j])
      if (decided[pol][i].seq[j] >= first_to_leave(number) &&
          decision[pol].exists(decided[pol][i].seq[j]))
        decision[pol][decided[pol][i].seq[j]][2] = 1'b1;
  endfunction

  // A hold decision erases its interval and settles once two references after the
  // last mark agree, and under doubt once the home run is back.
  function void decide_hold(int pol, int e, bit late, bit raise, bit asked, longint number);
    bit settle, changed, doubted;
    interval_t interval;
    interval = previous[pol];
    doubted = doubt[pol] || raise;
    settle = !interval.marked && !current[pol].marked && !move_pending[pol] &&
        e == e_last[pol] && (!doubted || search_run[pol][SHIFT_MAX] >= DOUBT_RUN);
    changed = settle && e_last[pol] != accepted[pol];
    foreach (interval.seq[i]) decision[pol][interval.seq[i]] = {1'b1, 2'(accepted[pol])};
    if (late) erase_earlier(pol);
    if (raise || asked) erase_trusted(pol, number, interval.number);
    if (raise) doubt_events[pol]++;
    if (settle) accepted[pol] = e_last[pol];
    if (settle && doubted) probation[pol] = PROBATION;
    hold[pol] = !settle;
    doubt[pol] = doubted && !settle;
    count_decision(pol, changed, 1'b1, 1'b0, late);
    lone_before[pol] = lone[pol];
    lone[pol] = 1'b0;
    held[pol] = 1'b0;
    e_last[pol] = e;
  endfunction

  // No jump near the reference that closes an interval but its candidate
  function automatic bit quiet_reference(interval_t interval, interval_t next);
    if (next.jump_head) return 1'b0;
    foreach (interval.jump_tail[i]) if (interval.jump_tail[i] != interval.min_offset) return 1'b0;
    return 1'b1;
  endfunction

  function void decide_ordinary(int pol, int e, bit suspected, bit asked, bit garbled,
                                longint number);
    bit dis, conf, unc, late, whole, localized, raise;
    int k, low, high, rotation;
    bit erase;
    interval_t interval;
    interval = previous[pol];
    late = held[pol] && e != accepted[pol];
    raise = (garbled || (probation[pol] != 0 && e != accepted[pol])) && !hold[pol] &&
        !doubt[pol] && !interval.marked && !asked;
    if (hold[pol] || doubt[pol] || interval.marked || asked || raise) begin
      decide_hold(pol, e, late, raise, asked, number);
      return;
    end
    if (probation[pol] == 0 && search_run[pol][SHIFT_MAX] >= TRUST_RUN && e == accepted[pol])
      trusted[pol] = interval.number - TRUST_RUN + 1;
    if (probation[pol] != 0) probation[pol]--;
    dis = e_last[pol] != accepted[pol];
    conf = dis && e == e_last[pol];
    unc = dis && !conf;
    localized = conf && is_single(interval) && !is_weak(current[pol]) && !is_weak(earlier[pol]) &&
        !current[pol].marked && !lone[pol] && !lone_before[pol] &&
        quiet_reference(interval, current[pol]);
    whole = unc || lone[pol] || late || (is_weak(interval) && !is_single(interval)) ||
        (suspected && !conf) || (conf && !localized);
    k = interval.min_offset;
    low = k - int'(cfg.erase_half);
    high = k + int'(cfg.erase_half) - 1;
    foreach (interval.seq[i]) begin
      rotation = accepted[pol];
      erase = 1'b0;
      if (localized) begin
        rotation = int'(interval.offset[i]) < k ? accepted[pol] : e_last[pol];
        erase = int'(interval.offset[i]) >= low && int'(interval.offset[i]) <= high;
      end else if (conf) begin
        rotation = e_last[pol];
      end
      if (whole) erase = 1'b1;
      decision[pol][interval.seq[i]] = {erase, 2'(rotation)};
      if (erase) own[pol][interval.seq[i]] = 1'b1;
    end

    // A change that is not localized, or one localized before and now contradicted,
    // also erases the interval before.
    if ((conf && !localized) || late) erase_earlier(pol);
    if (conf) accepted[pol] = e_last[pol];
    count_decision(pol, conf, whole, localized, late);
    lone_before[pol] = lone[pol];
    lone[pol] = unc || (conf && !localized) || late;
    held[pol] = localized;
    e_last[pol] = e;
  endfunction

  // REALIGNMENT
  // Bound of a realigned move: the first of the last seven deciding references whose
  // home error differs from the error at the asked offset, or a later interval up to m
  // with a step mark.
  function automatic bit find_bound(int pol, output longint bound);
    longint m;
    bit found;
    m = previous[pol].number;
    found = 1'b0;
    bound = -1;
    foreach (history[pol][i])
    if (!found && history[pol][i].reference >= m - BOUND_DECISIONS + 1 &&
        history[pol][i].reference <= m && history[pol][i].home != request_error[pol]) begin
      found = 1'b1;
      bound = history[pol][i].reference;
    end
    if (!found) return 1'b0;
    if (previous[pol].step_marked) begin
      bound = m;
      return 1'b1;
    end
    // the entry of reference j holds the mark of interval j - 1
    foreach (history[pol][i])
    if (history[pol][i].marked && history[pol][i].reference - 1 > bound &&
        history[pol][i].reference - 1 <= m)
      bound = history[pol][i].reference - 1;
    return 1'b1;
  endfunction

  function automatic int free_range(int pol);
    for (int i = 0; i < RANGES; i++) if (!ranges[pol][i].valid) return i;
    return -1;
  endfunction

  // Decided interval by its number, from the history of decided intervals
  function automatic bit find_interval(int pol, longint number, output interval_t found);
    if (previous[pol].number == number) begin
      found = previous[pol];
      return 1'b1;
    end
    if (current[pol].number == number) begin
      found = current[pol];
      return 1'b1;
    end
    foreach (decided[pol][i])
    if (decided[pol][i].number == number) begin
      found = decided[pol][i];
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void release_interval(int pol, interval_t interval, int rotation, longint number);
    foreach (interval.seq[i])
    if (interval.seq[i] >= first_to_leave(number)) begin
      decision[pol][interval.seq[i]] = {1'b0, 2'(rotation)};
      if (own[pol].exists(interval.seq[i])) own[pol].delete(interval.seq[i]);
    end
  endfunction

  // The decision at the reference that asked for a taken move with a bound erases up to
  // the bound and releases the intervals after it at the new rotation.
  function void realign_move(int pol, longint bound, int slot, longint number);
    interval_t interval, first;
    int rotation;
    bit changed;
    interval = previous[pol];
    rotation = request_error[pol];
    erase_trusted(pol, number, bound + 1);
    foreach (decided[pol][i])
    if (decided[pol][i].number > bound && decided[pol][i].number < interval.number)
      release_interval(pol, decided[pol][i], rotation, number);
    if (bound >= interval.number) begin
      foreach (interval.seq[i]) decision[pol][interval.seq[i]] = {1'b1, 2'(accepted[pol])};
    end else begin
      release_interval(pol, interval, rotation, number);
    end
    if (!find_interval(pol, bound + 1, first)) $fatal(1, "frame model: interval %0d not kept", bound + 1);
    ranges[pol][slot] = '{1'b1, 1'b0, first.seq[0] - longint'(first.offset[0]), 0,
                          move_offset[pol]};
    realign_slot[pol] = slot;
    realign_entry[pol] = realigned_log.size();
    realigned_log.push_back('{pol, move_offset[pol], first.start, 0, bound});
    changed = rotation != accepted[pol];
    accepted[pol] = rotation;
    trusted[pol] = bound;
    realign[pol] = 1'b1;
    move_realigned[pol] = 1'b1;
    hold[pol] = 1'b0;
    doubt[pol] = 1'b0;
    count_decision(pol, changed, 1'b1, 1'b0, 1'b0);
    realigned_events[pol]++;
    lone_before[pol] = lone[pol];
    lone[pol] = 1'b0;
    held[pol] = 1'b0;
    e_last[pol] = rotation;
  endfunction

  // While W is set an interval is released when the references on both sides agree
  // with A, and any other decision holds. A reference is read where its symbol sits,
  // at the asked offset before the switch and at home from the switch on.
  function void decide_realigned(int pol, longint ref_seq, longint number);
    int e;
    bit clean, last;
    interval_t interval;
    interval = previous[pol];
    e = switch_seq[pol] >= 0 && ref_seq + move_offset[pol] >= switch_seq[pol] ?
        offset_error[pol][SHIFT_MAX] : offset_error[pol][move_offset[pol]+SHIFT_MAX];
    last = switch_seq[pol] >= 0 && ref_seq >= switch_seq[pol];
    clean = e_last[pol] == accepted[pol] && e == accepted[pol] && !interval.step_marked &&
        !(is_weak(interval) && !is_single(interval));
    if (!clean) begin
      realign[pol] = 1'b0;
      decide_hold(pol, e, held[pol] && e != accepted[pol], 1'b0, 1'b0, number);
      return;
    end
    foreach (interval.seq[i]) decision[pol][interval.seq[i]] = {1'b0, 2'(accepted[pol])};
    count_decision(pol, 1'b0, 1'b0, 1'b0, 1'b0);
    lone_before[pol] = lone[pol];
    lone[pol] = 1'b0;
    held[pol] = 1'b0;
    e_last[pol] = e;
    if (last) realign[pol] = 1'b0;
  endfunction

  function void decide(int pol, int e, bit suspected, bit asked, bit garbled, longint ref_seq,
                       longint number);
    history_t entry;
    longint bound;
    int slot;
    entry = '{current[pol].number, e, previous[pol].step_marked};
    if (realign[pol]) begin
      decide_realigned(pol, ref_seq, number);
    end else if (asked && move_predicted[pol] && find_bound(pol, bound) &&
                 free_range(pol) >= 0) begin
      slot = free_range(pol);
      realign_move(pol, bound, slot, number);
    end else begin
      decide_ordinary(pol, e, suspected, asked, garbled, number);
    end
    history[pol].push_back(entry);
    while (history[pol].size() > BOUND_DECISIONS) void'(history[pol].pop_front());
  endfunction

  // POSITION SEARCH
  // Errors at the offsets around a reference, and whether a move is suspected or asked
  // for. From an ask to the mark of its move the references update nothing here.
  function void search(int pol, longint seq, int known_quadrant, output bit suspected,
                       output bit asked);
    int best, port;
    for (int d = -SHIFT_MAX; d <= SHIFT_MAX; d++)
    offset_error[pol][d+SHIFT_MAX] =
        int'(modulo(quadrant(aligned_symbol(pol, seq + d).sym.dec) - known_quadrant, 4));
    suspected = 1'b0;
    asked = 1'b0;
    if (move_pending[pol]) return;
    for (int d = -SHIFT_MAX; d <= SHIFT_MAX; d++) begin
      search_run[pol][d+SHIFT_MAX] = offset_error[pol][d+SHIFT_MAX] ==
          search_error[pol][d+SHIFT_MAX] ?
          (search_run[pol][d+SHIFT_MAX] < RUN_MAX ? search_run[pol][d+SHIFT_MAX] + 1 : RUN_MAX) : 0;
      search_error[pol][d+SHIFT_MAX] = offset_error[pol][d+SHIFT_MAX];
    end
    for (int d = -SHIFT_MAX; d <= SHIFT_MAX; d++)
    if (d != 0 && search_run[pol][SHIFT_MAX] < 3 &&
        search_run[pol][d+SHIFT_MAX] > search_run[pol][SHIFT_MAX])
      suspected = 1'b1;
    if (search_run[pol][SHIFT_MAX] >= MOVE_RUN) return;
    best = 0;
    for (int distance = 1; distance <= SHIFT_MAX && best == 0; distance++)
    if (search_run[pol][SHIFT_MAX-distance] >= MOVE_RUN) best = -distance;
    else if (search_run[pol][SHIFT_MAX+distance] >= MOVE_RUN) best = distance;
    if (best == 0) return;
    asked = 1'b1;
    request_error[pol] = offset_error[pol][best+SHIFT_MAX];
    search_run[pol] = '{default: 0};
    doubt[pol] = 1'b0;
    error_before[pol] = 0;
    change_latest[pol] = 1'b0;
    change_before[pol] = 1'b0;
    move_pending[pol] = 1'b1;
    move_waiting[pol] = 1'b1;
    move_offset[pol] = best;
    move_realigned[pol] = 1'b0;
    switch_seq[pol] = -1;
    move_events[pol]++;
    // The decision on this reference needs to know whether the lock machine takes the
    // move in the next clock. The take checks the prediction.
    port = swapped ? 1 - pol : pol;
    move_predicted[pol] = state == LOCKED && int'(delay[port]) - best >= 0 &&
        int'(delay[port]) - best <= DELAY_MAX;
  endfunction

  // The lock machine takes a move in the clock after it was asked for. The next
  // aligned beat carries the mark on that polarization from its switch position, or
  // from lane 0 when the move was not taken.
  function void take_move(int pol);
    int port, next_delay, difference, lane;
    bit taken;
    port = swapped ? 1 - pol : pol;
    next_delay = int'(delay[port]) - move_offset[pol];
    taken = state == LOCKED && next_delay >= 0 && next_delay <= DELAY_MAX;
    if (taken != move_predicted[pol])
      $fatal(1, "frame model: the lock state or delay changed between the ask for a move %s",
             "and its take, which the model does not cover");
    mark_next[pol] = 1'b1;
    mark_lane[pol] = 0;
    if (!taken) return;
    lane = next_index % PILOT_PERIOD;
    mark_lane[pol] = move_offset[pol] > 0 && lane < move_offset[pol] ?
        move_offset[pol] - lane : 0;
    search_switch[port] = 1'b1;
    search_switch_lane[port] = mark_lane[pol];
    search_old_delay[port] = delay[port];
    delay[port] = next_delay;
    switch_seq[pol] = aligned_count + mark_lane[pol];
    if (move_realigned[pol]) begin
      ranges[pol][realign_slot[pol]].switched = 1'b1;
      ranges[pol][realign_slot[pol]].last = switch_seq[pol] - 1;
      realigned_log[realign_entry[pol]].switch_index = (next_index + mark_lane[pol]) % SF_LEN;
    end
    search_run[pol][SHIFT_MAX] = SWITCH_RUN;
    search_error[pol][SHIFT_MAX] = request_error[pol];
    latest_error[pol] = request_error[pol];
    expect_t[port] = unsigned'(int'(modulo(longint'(expect_t[port]) + move_offset[pol], SF_LEN)));
    difference = int'(wrap_signed(longint'(expect_t[1]) - longint'(expect_t[0]), 16));
    expect_late = difference <= 0 ? expect_t[0] : expect_t[1];
  endfunction

  function void slip_symbol(int pol, aligned_t sym, int unsigned s, longint number);
    int key, known_quadrant, error;
    bit suspected, asked, change, garbled;
    // References from the mark of a move on are after its switch.
    if (move_pending[pol] && sym.move_mark) move_pending[pol] = 1'b0;
    key = {sym.sym.rel, !sym.sym.jump};
    if (sym.sym.jump && s % PILOT_PERIOD < NEAR) current[pol].jump_head = 1'b1;
    if (sym.sym.jump && s % PILOT_PERIOD >= PILOT_PERIOD - NEAR)
      current[pol].jump_tail.push_back(s % PILOT_PERIOD);
    if (current[pol].seq.size() == 0) current[pol].start = s - s % PILOT_PERIOD;
    current[pol].seq.push_back(sym.seq);
    current[pol].offset.push_back(s % PILOT_PERIOD);
    if (key < current[pol].min_key) begin
      if (current[pol].seq.size() > 1)
        current[pol].other_rel = current[pol].min_rel < current[pol].other_rel ?
            current[pol].min_rel : current[pol].other_rel;
      current[pol].min_key = key;
      current[pol].min_offset = s % PILOT_PERIOD;
      current[pol].min_rel = sym.sym.rel;
    end else if (sym.sym.rel < current[pol].other_rel) begin
      current[pol].other_rel = sym.sym.rel;
    end
    if (sym.sym.rel < cfg.rel_thresh) current[pol].weak_count++;
    if (sym.mark) begin
      current[pol].marked = 1'b1;
      current[pol].step_marked = 1'b1;
    end
    if (sym.move_mark && !move_realigned[pol]) current[pol].marked = 1'b1;
    if (s % PILOT_PERIOD != PILOT_PERIOD - 1) return;
    known_quadrant = quadrant(known[pol][known_index(s)]);
    error = int'(modulo(quadrant(sym.sym.dec) - known_quadrant, 4));
    if (s == HDR_LEN + PILOT_PERIOD - 1) agree[pol] = error == e_last[pol];

    // garbled reference: three different errors in a row, or three changes in a row
    garbled = 1'b0;
    if (!move_pending[pol]) begin
      change = error != latest_error[pol];
      garbled = change && change_latest[pol] && (error != error_before[pol] || change_before[pol]);
      error_before[pol] = latest_error[pol];
      latest_error[pol] = error;
      change_before[pol] = change_latest[pol];
      change_latest[pol] = change;
    end

    // An ask for a move clears the history, this reference included.
    search(pol, sym.seq, known_quadrant, suspected, asked);

    references[pol]++;
    current[pol].number = references[pol];
    decide(pol, error, suspected, asked, garbled, sym.seq, number);
    if (previous[pol].number >= 0) decided[pol].push_back(previous[pol]);
    while (decided[pol].size() > HISTORY_INTERVALS) void'(decided[pol].pop_front());
    earlier[pol]  = previous[pol];
    previous[pol] = current[pol];
    clear_interval(current[pol]);
  endfunction

  // ALIGNMENT
  function aligned_t raw_symbol(int port, longint position);
    aligned_t out;
    out.valid = position >= 0 && position >= raw_base && position - raw_base < raw[port].size();
    out.sym   = out.valid ? raw[port][position-raw_base].sym : '0;
    out.mark  = out.valid ? raw[port][position-raw_base].mark : 1'b0;
    out.move_mark = 1'b0;
    return out;
  endfunction

  function void align(longint beat);
    aligned_beat_t out;
    int port;
    bit marked;
    longint position;
    out.index = next_index;
    marked = 1'b0;
    for (int pol = 0; pol < 2; pol++) begin
      port = swapped ? 1 - pol : pol;
      for (int lane = 0; lane < LANES; lane++) begin
        position = beat * LANES + lane;
        if (switch_pending[port] && position >= switch_at[port])
          out.sym[pol][lane] = raw_symbol(port, position - switch_delay[port]);
        else if (search_switch[port] && lane < search_switch_lane[port])
          out.sym[pol][lane] = raw_symbol(port, position - search_old_delay[port]);
        else out.sym[pol][lane] = raw_symbol(port, position - delay[port]);
        out.sym[pol][lane].seq = aligned_count + lane;
        out.sym[pol][lane].move_mark = mark_next[pol] && lane >= mark_lane[pol];
        if (out.sym[pol][lane].mark) marked = 1'b1;
      end
      mark_next[pol] = 1'b0;
      search_switch[port] = 1'b0;
    end

    // response moves switch inside the beat that holds their switch position
    for (int port = 0; port < 2; port++)
    if (switch_pending[port] && (beat + 1) * LANES > switch_at[port]) begin
      delay[port] = switch_delay[port];
      switch_pending[port] = 1'b0;
    end

    // Only a step mark rises, the mark of a move does not.
    if (marked && !marked_before) begin
      reach_q.push_back('{unsigned'(int'(modulo(longint'(out.index) - REACH * LANES, SF_LEN))),
                        aligned_beats - 1});
      rise_seen = 1'b1;
    end
    marked_before = marked;
    aligned_count += LANES;
    aligned_beats++;
    next_index = (next_index + LANES) % SF_LEN;
    aligned.push_back(out);
  endfunction

  // Whether the output erases a symbol around the switch of a response move
  function automatic bit in_window(int pol, longint seq);
    foreach (move_windows[pol][i])
    if (seq >= move_windows[pol][i].first && seq <= move_windows[pol][i].last) return 1'b1;
    return 1'b0;
  endfunction

  // Whether the output erases a symbol ahead of a rising mark
  function automatic bit reached(int unsigned s);
    foreach (reach_q[i])
    if (modulo(longint'(s) - reach_q[i].first, SF_LEN) < (REACH + 1) * LANES) return 1'b1;
    return 1'b0;
  endfunction

  // Aligned symbol by its count, from the beats still held
  function automatic aligned_t aligned_symbol(int pol, longint seq);
    longint   position;
    aligned_t none;
    none = '{default: 0};
    position = seq - aligned[0].sym[0][0].seq;
    if (position < 0 || position >= aligned.size() * LANES) return none;
    return aligned[position/LANES].sym[pol][position%LANES];
  endfunction

  // SLIP DECISIONS OF ONE ALIGNED BEAT
  function void decide_beat(longint number, aligned_beat_t beat);
    for (int lane = 0; lane < LANES; lane++)
    for (int pol = 0; pol < 2; pol++)
    slip_symbol(pol, beat.sym[pol][lane], (beat.index + lane) % SF_LEN, number);
  endfunction

  function automatic int rotation_status(int pol);
    return accepted[pol];
  endfunction

  // OUTPUT
  function frame_sym_t output_symbol(int pol, aligned_t sym, bit erase_all);
    frame_sym_t out;
    logic [2:0] applied;
    longint llr0, llr1, c0, c1;
    out = '0;
    out.keep = 1'b1;
    if (decision[pol].exists(sym.seq)) begin
      applied = decision[pol][sym.seq];
      decision[pol].delete(sym.seq);
    end else begin
      applied = {1'b0, 2'(accepted[pol])};
      undecided++;
    end
    llr0 = longint'(sym.sym.llr0);
    llr1 = longint'(sym.sym.llr1);
    case (applied[1:0])
      2'd0: begin
        c0 = llr0;
        c1 = llr1;
      end
      2'd1: begin
        c0 = llr1;
        c1 = neg(llr0);
      end
      2'd2: begin
        c0 = neg(llr0);
        c1 = neg(llr1);
      end
      default: begin
        c0 = neg(llr1);
        c1 = llr0;
      end
    endcase
    out.erase = applied[2] || erase_all;
    out.llr0  = out.erase ? '0 : llr_t'(c0);
    out.llr1  = out.erase ? '0 : llr_t'(c1);
    return out;
  endfunction

  // Aligned symbol of the beat before, the beat leaving or the beat after it
  function automatic aligned_t near_symbol(int pol, aligned_beat_t beat, longint seq);
    longint position;
    aligned_t none;
    none = '{default: 0};
    position = seq - beat.sym[pol][0].seq;
    if (position >= 0 && position < LANES) return beat.sym[pol][position];
    if (position < 0 && position >= -LANES && emitted_any)
      return last_emitted.sym[pol][position+LANES];
    if (position >= LANES && aligned.size() != 0) return aligned_symbol(pol, seq);
    return none;
  endfunction

  // A symbol inside a realignment range leaves from the aligned position d after its
  // own, with the window bit of that position and the decision of its own.
  function frame_sym_t realigned_symbol(int pol, aligned_beat_t beat, int lane, bit erase_all);
    aligned_t sym;
    longint seq;
    bit erase;
    int offset, size;
    seq = beat.sym[pol][lane].seq;
    for (int i = 0; i < RANGES; i++)
    if (ranges[pol][i].valid && ranges[pol][i].switched && seq >= ranges[pol][i].first &&
        seq <= ranges[pol][i].last) begin
      offset = ranges[pol][i].offset;
      size = offset < 0 ? -offset : offset;
      sym = near_symbol(pol, beat, seq + offset);
      sym.seq = seq;
      erase = in_window(pol, seq + offset) || seq <= ranges[pol][i].first + 4 + size ||
          (offset > 0 && seq > ranges[pol][i].last - offset);
      return output_symbol(pol, sym, erase_all || erase);
    end
    return output_symbol(pol, beat.sym[pol][lane], erase_all || in_window(pol, seq));
  endfunction

  function beat_t emit(aligned_beat_t beat, longint number);
    beat_t out;
    int unsigned s;
    bit erase_all;
    out = '0;
    own_beat = '0;
    for (int pol = 0; pol < 2; pol++)
    for (int lane = 0; lane < LANES; lane++)
    if (own[pol].exists(beat.sym[pol][lane].seq)) begin
      own_beat[pol][lane] = 1'b1;
      own[pol].delete(beat.sym[pol][lane].seq);
    end
    while (reach_q.size() != 0 && reach_q[0].beat < number) void'(reach_q.pop_front());
    // A realigned symbol can read the window bit of a position up to five before it.
    for (int pol = 0; pol < 2; pol++)
    while (move_windows[pol].size() != 0 &&
           move_windows[pol][0].last < beat.sym[pol][0].seq - FRAME_SHIFT_MAX)
      void'(move_windows[pol].pop_front());
    // a delivered superframe keeps counting through a new alignment
    if (deliver) beat.index = (out_index + LANES) % SF_LEN;
    out_index = beat.index;
    out.index = sf_index_t'(beat.index);
    for (int lane = 0; lane < LANES; lane++) begin
      s = (beat.index + lane) % SF_LEN;
      if (s == 0) begin
        deliver = state == LOCKED;
        missed  = !header_ok && !(agree[0] && agree[1]);
      end
      if (deliver) begin
        erase_all   = missed || state != LOCKED || reached(s);
        out.x[lane] = realigned_symbol(0, beat, lane, erase_all);
        out.y[lane] = realigned_symbol(1, beat, lane, erase_all);
      end else begin
        for (int pol = 0; pol < 2; pol++)
        if (decision[pol].exists(beat.sym[pol][lane].seq))
          decision[pol].delete(beat.sym[pol][lane].seq);
      end
    end
    for (int pol = 0; pol < 2; pol++)
    for (int i = 0; i < RANGES; i++)
    if (ranges[pol][i].valid && ranges[pol][i].switched &&
        ranges[pol][i].last <= beat.sym[pol][LANES-1].seq)
      ranges[pol][i].valid = 1'b0;
    last_emitted = beat;
    emitted_any  = 1'b1;
    return out;
  endfunction

  // RESPONSE MOVES
  // A move arrives with input beat n of step n. Aligned position A reads raw position
  // A - d, and its sequence number is A + LANES.
  function void response_move(move_t move, longint n);
    longint first, switch_position, latest;
    int moved, next_delay[2], size;
    bit refuse;
    first = n * LANES + longint'(move.lane);
    moved = int'(move.symbols);
    size = moved < 0 ? -moved : moved;
    refuse = 1'b0;
    for (int port = 0; port < 2; port++) begin
      next_delay[port] = int'(delay[port]) - moved;
      if (next_delay[port] < 0 || next_delay[port] > DELAY_MAX) refuse = 1'b1;
    end
    if (refuse) begin
      latest = 0;
      for (int port = 0; port < 2; port++) begin
        switch_position = first + longint'(delay[port]) - (moved > 0 ? moved : 0);
        if (switch_position > latest) latest = switch_position;
      end
      refused_step = latest / LANES + 1;
      refused_moves++;
      return;
    end
    response_moves++;
    for (int pol = 0; pol < 2; pol++) begin
      int port;
      port = swapped ? 1 - pol : pol;
      switch_position = first + longint'(delay[port]) - (moved > 0 ? moved : 0);
      switch_pending[port] = 1'b1;
      switch_at[port] = switch_position;
      switch_delay[port] = unsigned'(next_delay[port]);
      move_windows[pol].push_back('{switch_position - 5 + LANES,
                                    switch_position + 4 + size + LANES});
    end
    if (state != HUNT) begin
      for (int port = 0; port < 2; port++)
      expect_t[port] = unsigned'(int'(modulo(longint'(expect_t[port]) + moved, SF_LEN)));
      expect_late = unsigned'(int'(modulo(longint'(expect_late) + moved, SF_LEN)));
    end
  endfunction

  // A refused move acts as i_restart in the clock after its switch would have formed.
  function void refused_clock(longint step);
    if (refused_restart) begin
      refused_restart = 1'b0;
      restart();
    end
    if (step >= 0 && step == refused_step) begin
      refused_restart = 1'b1;
      refused_step = -1;
    end
  endfunction

  // BEAT
  function void push_beat(in_t beat);
    hit_pair_t best;
    beat_t out;
    longint n;
    bit take[2];
    bit reach_count;
    counts_t shown;
    n = steps;
    step_counts = '{'{0, 0}, '{0, 0}};
    // A rising mark counts one erasure on both polarizations in the step that sees it,
    // without the delay of the slip decisions.
    reach_count = rise_seen;
    rise_seen = 1'b0;
    take = move_waiting;
    move_waiting = '{0, 0};

    // output of aligned beat n - K
    if (n >= K - 1) out = emit(aligned.pop_front(), n - K);
    else out = '0;

    // alignment of input beat n - 1, decisions of aligned beat n - 3
    // Step 0 forms aligned beat -1 from positions before reset, which hold no symbol.
    align(n - 1);
    if (n >= 2) decide_beat(n - 3, aligned[aligned.size()-3]);

    // raw symbols and correlation of input beat n
    for (int port = 0; port < 2; port++) begin
      best.port[port].valid = 1'b0;
      best.port[port].c = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        raw_t sym;
        sym.sym  = port == 0 ? beat.x[lane] : beat.y[lane];
        sym.mark = beat.side.step;
        raw[port].push_back(sym);
        correlate(port, sym.sym, n * LANES + lane, best.port[port], lane);
      end
      if (best.port[port].valid && best.port[port].c < int'(cfg.hdr_thresh))
        best.port[port].valid = 1'b0;
      if (n < (HDR_LEN - 1 + LANES - 1) / LANES) best.port[port].valid = 1'b0;
    end
    hits.push_back(best);
    while (raw[0].size() > 4 * LANES + 64) begin
      void'(raw[0].pop_front());
      void'(raw[1].pop_front());
      raw_base++;
    end

    if (beat.side.move.valid) response_move(beat.side.move, n);

    // lock machine on the hits of input beat n - 4
    if (n >= HIT_DELAY)
      lock_step(hits.pop_front(), unsigned'(int'(((n - HIT_DELAY) * LANES) % SF_LEN)));

    // moves asked for in the step before
    for (int pol = 0; pol < 2; pol++) if (take[pol]) take_move(pol);

    for (int pol = 0; pol < 2; pol++) begin
      if (step_counts.slip[pol] > max_count) max_count = step_counts.slip[pol];
      if (step_counts.erased[pol] > max_count) max_count = step_counts.erased[pol];
    end
    // The unit decides the intervals of a beat COUNT_DELAY steps after its position search,
    // so its status shows the counts of step n - COUNT_DELAY.
    counts_wait.push_back(step_counts);
    if (counts_wait.size() > COUNT_DELAY) shown = counts_wait.pop_front();
    else shown = '{'{0, 0}, '{0, 0}};
    if (reach_count) for (int pol = 0; pol < 2; pol++) shown.erased[pol]++;
    for (int pol = 0; pol < 2; pol++)
    if (shown.erased[pol] > max_count) max_count = shown.erased[pol];
    counts_q.push_back(shown);
    refused_clock(n);
    steps++;
    out_q.push_back(out);
    own_q.push_back(n >= K - 1 ? own_beat : '0);
    next_q.push_back('{1'b1, out});
  endfunction

  function void push_bubble();
    for (int pol = 0; pol < 2; pol++) if (move_waiting[pol]) take_move(pol);
    move_waiting = '{0, 0};
    refused_clock(-1);
    next_q.push_back('{1'b0, '0});
  endfunction

endclass
