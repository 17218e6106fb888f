module tb_chain #(
    parameter int LANES = 16,
    parameter int DEPTH = 72
);
  import pdsp_pkg::*;
  import pdsp_model_pkg::*;

  `include "chain_stim.svh"

  localparam int WATCHDOG_CLOCKS = 400_000;
  localparam int DRAIN_CLOCKS = 600;
  localparam real STALL_BURST = 65.0;  // FEC stall contract
  localparam real STALL_LEAK = 0.024;
  localparam int FOE_LATENCY = 6;
  localparam int CPE_LATENCY = 9;
  localparam int CPE_LOOKAHEAD = (5 + LANES - 1) / LANES;
  localparam int UNWRAP_LATENCY = 5;
  localparam int FB_LATENCY = 3;
  localparam int FRAME_LATENCY = 1;
  localparam int FRAME_INPUT_DELAY = FOE_LATENCY + CPE_LATENCY + UNWRAP_LATENCY;
  localparam int EGRESS_INPUT_DELAY = FRAME_INPUT_DELAY + FRAME_LATENCY;
  localparam int EGRESS_READ_DELAY = 2;  // written beat to its first clock on the stream
  localparam int HISTORY = 64;
  localparam int FRAME_DELAY = (LANES + 190) / LANES + 6 > 55 ? (LANES + 190) / LANES + 6 : 55;  // beats through pdsp_frame

  typedef chain_model#(LANES) model_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  always #1302 clk = ~clk;

  // DRIVEN INPUTS
  cfg_t cfg;
  logic foe_restart;
  logic frame_restart;
  logic eq_valid;
  tag_t eq_tag;
  move_t eq_move;
  eq_sample_t [LANES-1:0] eq_x;
  eq_sample_t [LANES-1:0] eq_y;
  logic tready;
  logic dp_rst_req;
  logic trunc_pending;

  // CHAIN
  logic fb_valid;
  tag_t fb_tag;
  fb_sym_t [LANES-1:0] fb_x;
  fb_sym_t [LANES-1:0] fb_y;
  foe_status_t foe_status;
  unwrap_status_t unwrap_status;
  frame_status_t frame_status;
  egress_status_t egress_status;
  logic egress_rst_done;
  logic trunc_taken;

  logic foe_valid;
  beat_side_t foe_side;
  polar_t [LANES-1:0] foe_x;
  polar_t [LANES-1:0] foe_y;

  pdsp_foe #(
      .LANES(LANES)
  ) u_foe (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_cfg     (cfg.foe),
      .i_restart (foe_restart),
      .i_valid   (eq_valid),
      .i_tag     (eq_tag),
      .i_move    (eq_move),
      .i_x       (eq_x),
      .i_y       (eq_y),
      .i_fb_valid(fb_valid),
      .i_fb_x    (fb_x),
      .i_fb_y    (fb_y),
      .o_valid   (foe_valid),
      .o_side    (foe_side),
      .o_x       (foe_x),
      .o_y       (foe_y),
      .o_status  (foe_status)
  );

  logic cpe_valid;
  beat_side_t cpe_side;
  cpe_sym_t [LANES-1:0] cpe_x;
  cpe_sym_t [LANES-1:0] cpe_y;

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

  logic unwrap_valid;
  beat_side_t unwrap_side;
  soft_sym_t [LANES-1:0] unwrap_x;
  soft_sym_t [LANES-1:0] unwrap_y;

  pdsp_unwrap #(
      .LANES(LANES)
  ) u_unwrap (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_cfg     (cfg.unwrap),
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

  logic frame_valid;
  sf_index_t frame_index;
  frame_sym_t [LANES-1:0] frame_x;
  frame_sym_t [LANES-1:0] frame_y;

  pdsp_frame #(
      .LANES(LANES)
  ) u_frame (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cfg    (cfg.frame),
      .i_restart(frame_restart),
      .i_valid  (unwrap_valid),
      .i_side   (unwrap_side),
      .i_x      (unwrap_x),
      .i_y      (unwrap_y),
      .o_valid  (frame_valid),
      .o_index  (frame_index),
      .o_x      (frame_x),
      .o_y      (frame_y),
      .o_status (frame_status)
  );

  logic tvalid;
  logic [2*LANES*SLOT_W-1:0] tdata;
  logic [2*LANES*SLOT_W/8-1:0] tkeep;
  logic tlast;
  logic [1:0] tuser;

  pdsp_egress #(
      .LANES(LANES),
      .DEPTH(DEPTH)
  ) u_egress (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_dp_rst_req   (dp_rst_req),
      .o_dp_rst_done  (egress_rst_done),
      .i_cfg          (cfg.egress),
      .i_valid        (frame_valid),
      .i_index        (frame_index),
      .i_x            (frame_x),
      .i_y            (frame_y),
      .i_trunc_pending(trunc_pending),
      .o_trunc_taken  (trunc_taken),
      .o_tvalid       (tvalid),
      .i_tready       (tready),
      .o_tdata        (tdata),
      .o_tkeep        (tkeep),
      .o_tlast        (tlast),
      .o_tuser        (tuser),
      .o_status       (egress_status)
  );

  // MODEL AND STIMULUS
  model_t model;
  chain_stim #(LANES) stim;
  string scenario;
  int unsigned seed;
  int unsigned beats_to_send;
  longint unsigned cycle;
  int unsigned sent;
  int unsigned failures;
  real stall_level;
  real stall_rate;
  real if_target;  // offset the estimate must reach, cycles per symbol

  model_t::foe_beat_t foe_seen;
  model_t::cpe_beat_t cpe_seen;
  model_t::unwrap_beat_t unwrap_seen;
  model_t::fb_beat_t fb_seen;
  model_t::frame_beat_t frame_seen;
  model_t::stream_beat_t stream_seen;
  int unsigned count_foe, count_cpe, count_unwrap, count_fb, count_frame, count_stream;
  int unsigned foe_flagged;  // foe beats with the step flag

  // REPORTING
  // +mismatches=N reports the first N mismatches before the test stops, for debugging.
  int unsigned mismatches_seen;
  int unsigned mismatch_limit;

  function automatic void mismatch(string unit, int unsigned beat, int lane, string field,
                                   string expected, string seen);
    mismatches_seen++;
    if (mismatches_seen < mismatch_limit) begin
      $display("mismatch: %s beat %0d lane %0d %s: expected %s, seen %s (cycle %0d)", unit, beat,
               lane, field, expected, seen, cycle);
      return;
    end
    $error("%s beat %0d lane %0d %s: expected %s, seen %s (cycle %0d)", unit, beat, lane, field,
           expected, seen, cycle);
    $fatal(1, "chain mismatch in %s", unit);
  endfunction

  function automatic void check_field(string unit, int unsigned beat, int lane, string field,
                                      longint expected, longint seen);
    if (expected !== seen)
      mismatch(unit, beat, lane, field, $sformatf("%0d", expected), $sformatf("%0d", seen));
  endfunction

  function automatic void check_side(string unit, int unsigned beat, beat_side_t expected,
                                     beat_side_t seen);
    check_field(unit, beat, -1, "tag", longint'(expected.tag), longint'(seen.tag));
    check_field(unit, beat, -1, "freq", longint'(expected.freq), longint'(seen.freq));
    check_field(unit, beat, -1, "step", longint'(expected.step), longint'(seen.step));
    check_field(unit, beat, -1, "move", longint'(expected.move), longint'(seen.move));
  endfunction

  // UNIT COMPARISONS
  function automatic void compare_foe();
    model_t::foe_beat_t expected;
    if (model.foe.out_q.size() == 0) mismatch("foe", count_foe, -1, "valid", "no beat", "a beat");
    expected = model.foe.out_q.pop_front();
    check_side("foe", count_foe, expected.side, foe_side);
    if (foe_side.step) begin
      foe_flagged++;
      flag_episode(count_foe);
    end
    step_foe_beat(count_foe, foe_side.step);
    if (foe_side.freq > FREQ_LIMIT || foe_side.freq < -FREQ_LIMIT)
      mismatch("foe", count_foe, -1, "freq", "within the limit", $sformatf("%0d", foe_side.freq));
    for (int lane = 0; lane < LANES; lane++) begin
      check_field("foe", count_foe, lane, "x.psi", longint'(expected.x[lane].psi),
                  longint'(foe_x[lane].psi));
      check_field("foe", count_foe, lane, "x.mag", longint'(expected.x[lane].mag),
                  longint'(foe_x[lane].mag));
      check_field("foe", count_foe, lane, "y.psi", longint'(expected.y[lane].psi),
                  longint'(foe_y[lane].psi));
      check_field("foe", count_foe, lane, "y.mag", longint'(expected.y[lane].mag),
                  longint'(foe_y[lane].mag));
    end
    count_foe++;
  endfunction

  function automatic void compare_cpe_lane(int unsigned beat, int lane, string pol,
                                           cpe_sym_t expected, cpe_sym_t seen);
    check_field("cpe", beat, lane, {pol, ".psi"}, longint'(expected.psi), longint'(seen.psi));
    check_field("cpe", beat, lane, {pol, ".mag"}, longint'(expected.mag), longint'(seen.mag));
    check_field("cpe", beat, lane, {pol, ".phi"}, longint'(expected.phi), longint'(seen.phi));
  endfunction

  function automatic void compare_cpe();
    model_t::cpe_beat_t expected;
    if (model.cpe.out_q.size() == 0) mismatch("cpe", count_cpe, -1, "valid", "no beat", "a beat");
    expected = model.cpe.out_q.pop_front();
    check_side("cpe", count_cpe, expected.side, cpe_side);
    for (int lane = 0; lane < LANES; lane++) begin
      compare_cpe_lane(count_cpe, lane, "x", expected.x[lane], cpe_x[lane]);
      compare_cpe_lane(count_cpe, lane, "y", expected.y[lane], cpe_y[lane]);
    end
    count_cpe++;
  endfunction

  function automatic void compare_soft_lane(int unsigned beat, int lane, string pol,
                                            soft_sym_t expected, soft_sym_t seen);
    check_field("unwrap", beat, lane, {pol, ".dec"}, longint'(expected.dec), longint'(seen.dec));
    check_field("unwrap", beat, lane, {pol, ".llr0"}, longint'(expected.llr0), longint'(seen.llr0));
    check_field("unwrap", beat, lane, {pol, ".llr1"}, longint'(expected.llr1), longint'(seen.llr1));
    check_field("unwrap", beat, lane, {pol, ".rel"}, longint'(expected.rel), longint'(seen.rel));
    check_field("unwrap", beat, lane, {pol, ".jump"}, longint'(expected.jump), longint'(seen.jump));
  endfunction

  // LLR signs against the decisions, and in the phase scenario against the bits sent
  int unsigned sign_errors, rotation_errors, truth_checked;
  int rotation_seen[2];

  function automatic void check_soft_truth(int pol, int lane, soft_sym_t seen);
    logic [1:0] sent_bits;
    longint unsigned count;
    int rotation;
    if ((seen.llr0 != 0 && (seen.llr0 < 0) != seen.dec[0]) ||
        (seen.llr1 != 0 && (seen.llr1 < 0) != seen.dec[1]))
      sign_errors++;
    if (!stim.record || reset_count != 0 || count_unwrap < 2) return;
    if (seen.llr0 == 0 || seen.llr1 == 0) sign_errors++;
    count = longint'(count_unwrap) * LANES + lane;
    sent_bits = pol == 0 ? stim.sent_x[count] : stim.sent_y[count];
    rotation = int'(modulo(
        longint'({seen.dec[1], seen.dec[1] ^ seen.dec[0]}) -
                           longint'({sent_bits[1], sent_bits[1] ^ sent_bits[0]}),
        4
    ));
    if (rotation_seen[pol] < 0) rotation_seen[pol] = rotation;
    else if (rotation != rotation_seen[pol]) rotation_errors++;
    truth_checked++;
  endfunction

  function automatic void compare_unwrap();
    model_t::unwrap_beat_t expected;
    if (model.unwrap.out_q.size() == 0)
      mismatch("unwrap", count_unwrap, -1, "valid", "no beat", "a beat");
    expected = model.unwrap.out_q.pop_front();
    check_side("unwrap", count_unwrap, expected.side, unwrap_side);
    for (int lane = 0; lane < LANES; lane++) begin
      compare_soft_lane(count_unwrap, lane, "x", expected.x[lane], unwrap_x[lane]);
      compare_soft_lane(count_unwrap, lane, "y", expected.y[lane], unwrap_y[lane]);
      check_soft_truth(0, lane, unwrap_x[lane]);
      check_soft_truth(1, lane, unwrap_y[lane]);
    end
    count_unwrap++;
  endfunction

  function automatic void compare_fb();
    model_t::fb_beat_t expected;
    if (model.unwrap.fb_q.size() == 0)
      mismatch("unwrap fb", count_fb, -1, "valid", "no beat", "a beat");
    expected = model.unwrap.fb_q.pop_front();
    check_field("unwrap fb", count_fb, -1, "tag", longint'(expected.tag), longint'(fb_tag));
    for (int lane = 0; lane < LANES; lane++) begin
      check_field("unwrap fb", count_fb, lane, "x.theta", longint'(expected.x[lane].theta),
                  longint'(fb_x[lane].theta));
      check_field("unwrap fb", count_fb, lane, "x.dec", longint'(expected.x[lane].dec),
                  longint'(fb_x[lane].dec));
      check_field("unwrap fb", count_fb, lane, "y.theta", longint'(expected.y[lane].theta),
                  longint'(fb_y[lane].theta));
      check_field("unwrap fb", count_fb, lane, "y.dec", longint'(expected.y[lane].dec),
                  longint'(fb_y[lane].dec));
    end
    count_fb++;
  endfunction

  function automatic void compare_frame_lane(int unsigned beat, int lane, string pol,
                                             frame_sym_t expected, frame_sym_t seen);
    check_field("frame", beat, lane, {pol, ".keep"}, longint'(expected.keep), longint'(seen.keep));
    check_field("frame", beat, lane, {pol, ".erase"}, longint'(expected.erase),
                longint'(seen.erase));
    check_field("frame", beat, lane, {pol, ".llr0"}, longint'(expected.llr0), longint'(seen.llr0));
    check_field("frame", beat, lane, {pol, ".llr1"}, longint'(expected.llr1), longint'(seen.llr1));
  endfunction

  logic [1:0][LANES-1:0] own_seen;  // lanes erased by their own interval's decision

  function automatic void compare_frame();
    model_t::frame_beat_t expected;
    if (model.frame.out_q.size() == 0)
      mismatch("frame", count_frame, -1, "valid", "no beat", "a beat");
    expected = model.frame.out_q.pop_front();
    own_seen = model.frame.own_q.pop_front();
    // o_index has a meaning only on beats with a kept symbol
    for (int lane = 0; lane < LANES; lane++)
    if (expected.x[lane].keep || expected.y[lane].keep) begin
      check_field("frame", count_frame, -1, "index", longint'(expected.index),
                  longint'(frame_index));
      break;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      compare_frame_lane(count_frame, lane, "x", expected.x[lane], frame_x[lane]);
      compare_frame_lane(count_frame, lane, "y", expected.y[lane], frame_y[lane]);
      check_delivered(0, lane, frame_x[lane]);
      check_delivered(1, lane, frame_y[lane]);
    end
    count_frame++;
  endfunction

  // DELIVERED PAYLOAD AGAINST THE TRANSMITTER
  // Each kept payload symbol is looked up at the transmit position that its index names
  // in the superframe nearest to the stream's own position. An interval of 64 positions
  // with WRONG_LIMIT or more wrong symbols left unerased is counted as delivered wrong,
  // which a lone noise error is not. A single wrong symbol counts as well when the
  // stimulus saw it clear of noise, so that only a wrong carrier estimate or a wrong
  // correction can have turned it.
  localparam int WRONG_LIMIT = 2;
  longint watch_from;  // transmit position from which the scenario counts
  longint wrong_key[2];  // interval of the symbols counted in wrong_count
  int unsigned wrong_count[2];
  int unsigned delivered_wrong[2];  // unerased payload symbols unlike the ones sent
  int unsigned silent_intervals[2];
  int unsigned unexplained[2];  // wrong and not erased where noise leaves the symbol clear
  int unsigned watched_erased[2];  // kept payload at or after watch_from
  int unsigned watched_clean[2];
  longint window_from;  // transmit positions where erasures are counted on their own
  longint window_to;
  int unsigned window_erased[2];

  // CARRIER STEPS
  // The laser step and sweep scenarios hold every carrier step to the step flag of
  // pdsp_foe and the step erasure of pdsp_frame. The outcome of every delivered payload
  // position is kept, so that the rules can be applied once a step's flag episode is
  // known. An episode is a run of flagged beats whose gaps are at most the reach, since
  // the reach of the next rising mark covers such a gap.
  localparam int REACH = FRAME_DELAY - 3;  // beats erased ahead of a rising step mark
  localparam int DESKEW_MAX = 28;  // largest alignment delay of pdsp_frame, symbols
  localparam int FOLLOW_LATENCY = 47;  // beats to the flag of a followed step, a-priori mode
  localparam int DETECT_LATENCY = LANES == 80 ? 6 : LANES == 16 ? 12 : -1;  // steps of 1 to 7 GHz
  localparam int DETECT_MHZ = 1000;
  localparam int STEP_BEFORE = 2048;  // payload symbols ahead of the reach left unerased

  typedef enum byte unsigned {
    OUTCOME_NONE,
    OUTCOME_ERASED,
    OUTCOME_KEPT,
    OUTCOME_OWN  // erased by the ordinary decision of its own interval
  } outcome_e;
  outcome_e outcome[2][$];  // by transmit position, payload only
  bit track_steps;

  longint unsigned step_at[$];  // symbol count of each step
  int step_mhz[$];
  int step_first[$];  // first flagged beat, -1 before it
  int step_episode_end[$];  // last flagged beat of the first episode
  int step_last[$];  // last flagged beat before the next step
  int step_flagged[$];
  int step_episodes[$];

  function automatic void add_step(longint unsigned at, int mhz);
    step_at.push_back(at);
    step_mhz.push_back(mhz);
    step_first.push_back(-1);
    step_episode_end.push_back(-1);
    step_last.push_back(-1);
    step_flagged.push_back(0);
    step_episodes.push_back(0);
  endfunction

  // Latest step at or before a symbol count, -1 before the first
  function automatic int step_of(longint count);
    int found = -1;
    foreach (step_at[i]) if (longint'(step_at[i]) <= count) found = i;
    return found;
  endfunction

  // The laser step scenarios also count the payload from the second pilot after the
  // latest flagged beat. The output lags foe by more than the frame delay, so nothing
  // at or after the new watch_from has left when it moves.
  function automatic void step_foe_beat(int unsigned beat, bit flagged);
    int i;
    if (!flagged) return;
    i = step_of(longint'(beat + 1) * LANES - 1);
    if (i < 0) return;
    step_flagged[i]++;
    if (step_first[i] < 0) begin
      step_first[i] = int'(beat);
      step_episode_end[i] = int'(beat);
      step_episodes[i] = 1;
    end else if (int'(beat) - step_last[i] > REACH) begin
      step_episodes[i]++;
    end else if (step_episodes[i] == 1) begin
      step_episode_end[i] = int'(beat);
    end
    step_last[i] = int'(beat);
    if (scenario inside {"freq_step_pos", "freq_step_neg"}) begin
      watch_from = longint'(pilot_after(longint'(beat + 1) * LANES - 1, 2)) + 1;
      watched_erased = '{0, 0};
      watched_clean = '{0, 0};
    end
  endfunction

  function automatic void record_outcome(int pol, longint position, bit erased, bit own);
    if (position < 0) return;
    while (longint'(outcome[pol].size()) <= position) outcome[pol].push_back(OUTCOME_NONE);
    outcome[pol][position] = !erased ? OUTCOME_KEPT : own ? OUTCOME_OWN : OUTCOME_ERASED;
  endfunction

  function automatic outcome_e outcome_at(int pol, longint position);
    if (position < 0 || position >= longint'(outcome[pol].size())) return OUTCOME_NONE;
    return outcome[pol][position];
  endfunction

  function automatic bit is_payload(longint position);
    return sym_class(sf_index_t'(index_at(longint'(position)))) == SYM_PAYLOAD;
  endfunction

  // Unerased payload of the STEP_BEFORE payload positions ahead of the reach, which
  // starts R beats and the largest alignment delay before the first flagged beat.
  function automatic int unsigned kept_before(int i, int pol);
    longint position;
    int unsigned payload, kept;
    position = step_first[i] < 0 ? longint'(step_at[i] / LANES) : longint'(step_first[i]);
    position = (position - REACH) * LANES - DESKEW_MAX - 1;
    payload = 0;
    kept = 0;
    while (payload < STEP_BEFORE && position >= 0) begin
      if (is_payload(position)) begin
        payload++;
        if (outcome_at(pol, position) == OUTCOME_KEPT) kept++;
      end
      position--;
    end
    return kept;
  endfunction

  // Unerased payload from the step to the end of its first flag episode
  function automatic int unsigned kept_under_flag(int i, int pol);
    int unsigned kept = 0;
    if (step_episode_end[i] < 0) return 0;
    for (
        longint position = longint'(step_at[i]);
        position < longint'(step_episode_end[i] + 1) * LANES;
        position++
    )
    if (is_payload(position) && outcome_at(pol, position) == OUTCOME_KEPT) kept++;
    return kept;
  endfunction

  // First transmit position of the interval from which payload leaves again: the one
  // after the interval closed by the second reference after the last flagged beat
  function automatic longint release_at(int i);
    longint position;
    position = longint'(step_last[i] + 1) * LANES - 1;
    while (index_at(longint'(position)) % PILOT_PERIOD != PILOT_PERIOD - 1) position++;
    position += PILOT_PERIOD + 1;
    while (!is_payload(position)) position += PILOT_PERIOD;
    return position;
  endfunction

  // The frame section lets the ordinary decision of that interval erase it.
  function automatic int unsigned lost_in_interval(int pol, longint first);
    int unsigned lost = 0;
    for (longint position = first; position < first + PILOT_PERIOD; position++)
    if (is_payload(position) && !(outcome_at(pol, position) inside {OUTCOME_KEPT, OUTCOME_OWN}))
      lost++;
    return lost;
  endfunction

  // Payload of that interval not delivered unerased. A header inside the erased span
  // can be missed, and frame then delivers its whole superframe erased, so the first
  // payload interval of the next superframe stands in for it.
  function automatic int unsigned lost_after_flag(int i, int pol);
    longint first, header_start;
    int unsigned lost;
    first = release_at(i);
    lost = lost_in_interval(pol, first);
    header_start = first - longint'(index_at(longint'(first)));
    if (lost != 0 &&
        header_start + HDR_LEN > (longint'(step_first[i]) - REACH) * LANES - DESKEW_MAX)
      lost = lost_in_interval(pol, header_start + SF_LEN + HDR_LEN);
    return lost;
  endfunction

  function automatic int latency_limit(int mhz);
    return (mhz >= DETECT_MHZ || mhz <= -DETECT_MHZ) ? DETECT_LATENCY : FOLLOW_LATENCY;
  endfunction

  function automatic void step_report();
    $display("steps: size (MHz), beats to the first flag (limit), flagged beats, episodes, %s",
             "kept ahead of the reach X/Y, kept under the flag X/Y, lost after it X/Y");
    foreach (step_at[i])
    $display(
        "steps: %6d  %5d (%2d) %5d %2d  %4d/%-4d  %3d/%-3d  %2d/%-2d",
        step_mhz[i],
        step_first[i] < 0 ? -1 : step_first[i] - int'(step_at[i] / LANES),
        latency_limit(
            step_mhz[i]
        ),
        step_flagged[i],
        step_episodes[i],
        kept_before(
            i, 0
        ),
        kept_before(
            i, 1
        ),
        kept_under_flag(
            i, 0
        ),
        kept_under_flag(
            i, 1
        ),
        lost_after_flag(
            i, 0
        ),
        lost_after_flag(
            i, 1
        )
    );
  endfunction

  function automatic void check_steps();
    int latency;
    if (DETECT_LATENCY < 0) $fatal(1, "no detector latency stated for %0d lanes", LANES);
    foreach (step_at[i]) begin
      latency = step_first[i] < 0 ? -1 : step_first[i] - int'(step_at[i] / LANES);
      require(latency >= 0 && latency <= latency_limit(step_mhz[i]), $sformatf(
              "step %0d of %0d MHz flagged within %0d beats (%0d)",
              i,
              step_mhz[i],
              latency_limit(
                  step_mhz[i]
              ),
              latency
              ));
      for (int pol = 0; pol < 2; pol++) begin
        require(kept_before(i, pol) == STEP_BEFORE, $sformatf(
                "step %0d: the %0d payload symbols ahead of the reach unerased on tx %0d",
                i,
                STEP_BEFORE,
                pol
                ));
        require(
            kept_under_flag(i, pol) == 0, $sformatf(
            "step %0d: no payload unerased from the step to its last flagged beat on tx %0d", i, pol
            ));
        require(lost_after_flag(i, pol) == 0, $sformatf(
                "step %0d: the interval after the second reference past the flag unerased on tx %0d",
                i,
                pol
                ));
      end
    end
  endfunction

  // FLAG EPISODES
  // Every symbol of a flagged input beat and of the gaps inside an episode leaves
  // erased, and so do the raw positions that the reach must cover ahead of the first
  // flagged beat of an episode. Raw positions are symbol counts, since frame takes
  // every beat that the testbench sends, and a reset breaks that.
  localparam int REACH_COVERED = (LANES > DESKEW_MAX ? REACH : REACH - 1) * LANES;
  int flag_first[$];  // first flagged foe beat of each episode
  int flag_last[$];

  function automatic void flag_episode(int unsigned beat);
    if (flag_last.size() != 0 && int'(beat) - flag_last[$] <= REACH + 1) flag_last[$] = int'(beat);
    else begin
      flag_first.push_back(int'(beat));
      flag_last.push_back(int'(beat));
    end
  endfunction

  // Kept payload symbols among raw positions first to last
  function automatic int unsigned kept_raw(int pol, longint first, longint last);
    int unsigned kept = 0;
    for (longint count = first < 0 ? 0 : first; count <= last; count++)
    if (outcome_at(pol, longint'(stim.position_at(count))) == OUTCOME_KEPT &&
        is_payload(longint'(stim.position_at(count))))
      kept++;
    return kept;
  endfunction

  function automatic void check_flag_episodes();
    int unsigned under[2], ahead[2], delivered;
    if (reset_count != 0) return;
    delivered = 0;
    foreach (flag_first[i]) begin
      for (int pol = 0; pol < 2; pol++) begin
        under[pol] = kept_raw(pol, longint'(flag_first[i]) * LANES,
                              longint'(flag_last[i] + 1) * LANES - 1);
        ahead[pol] = kept_raw(pol, longint'(flag_first[i]) * LANES - REACH_COVERED,
                              longint'(flag_first[i]) * LANES - 1);
      end
      if (outcome_at(0, longint'(stim.position_at(longint'(flag_first[i]) * LANES))) != OUTCOME_NONE)
        delivered++;
      if (under[0] + under[1] + ahead[0] + ahead[1] != 0 || i < 8)
        $display("flag episode %0d: beats %0d to %0d, kept payload under it %0d/%0d, in the reach %0d/%0d",
                 i, flag_first[i], flag_last[i], under[0], under[1], ahead[0], ahead[1]);
      for (int pol = 0; pol < 2; pol++) begin
        require(under[pol] == 0, $sformatf(
                "no payload unerased on tx %0d in flag episode %0d (beats %0d to %0d)",
                pol,
                i,
                flag_first[i],
                flag_last[i]
                ));
        require(ahead[pol] == 0, $sformatf(
                "no payload unerased on tx %0d in the %0d raw positions ahead of flag episode %0d",
                pol,
                REACH_COVERED,
                i
                ));
      end
    end
    $display("flag episodes: %0d, %0d of them at delivered positions", flag_first.size(), delivered);
  endfunction

  int unsigned corrupt_kept[2];  // kept payload of the superframe with the corrupted header

  function automatic void close_interval(int pol);
    if (wrong_count[pol] >= WRONG_LIMIT) begin
      silent_intervals[pol]++;
      if (silent_intervals[pol] <= 8)
        $display(
            "tx %s interval at transmit position %0d: %0d symbols wrong and not erased",
            pol == 0 ? "X" : "Y",
            wrong_key[pol] * PILOT_PERIOD - longint'(stim.sf_start),
            wrong_count[pol]
        );
    end
    wrong_count[pol] = 0;
  endfunction

  function automatic void check_delivered(int pol, int lane, frame_sym_t seen);
    longint approx, position, key;
    int unsigned s;
    logic [1:0] decided;
    bit wrong;
    if (!seen.keep) return;
    s = (int'(frame_index) + lane) % SF_LEN;
    if (sym_class(sf_index_t'(s)) != SYM_PAYLOAD) return;
    approx   = longint'(stim.count) - longint'(FRAME_DELAY + EGRESS_INPUT_DELAY) * LANES;
    approx   = longint'(stim.position_at(approx < 0 ? 0 : longint'(approx)));
    position = approx - modulo(approx + longint'(stim.sf_start) - s, SF_LEN);
    if (approx - position > SF_LEN / 2) position += SF_LEN;
    key = (position + longint'(stim.sf_start)) / PILOT_PERIOD;
    if (key != wrong_key[pol]) begin
      close_interval(pol);
      wrong_key[pol] = key;
    end
    if (stim.corrupt_sf >= 0 && (position + longint'(stim.sf_start)) / SF_LEN == stim.corrupt_sf)
      corrupt_kept[pol]++;
    record_outcome(pol, position, seen.erase, own_seen[pol][lane]);
    if (seen.erase) begin
      if (position >= watch_from) watched_erased[pol]++;
      if (position >= window_from && position < window_to) window_erased[pol]++;
      track_run(pol, position, 1'b1, 1'b0);
      sweep_symbol(pol, position, 1'b1, 1'b0);
      pilot_slip_symbol(pol, position, 1'b1, 1'b0);
      return;
    end
    decided = {seen.llr1 < 0, seen.llr0 < 0};
    wrong   = position < 0 || !stim.held(position) || decided != stim.bits_at(pol, position);
    track_run(pol, position, 1'b0, wrong);
    sweep_symbol(pol, position, 1'b0, wrong);
    pilot_slip_symbol(pol, position, 1'b0, wrong);
    if (wrong && position >= 0 && stim.held(position) && stim.clear_at(pol, position)) begin
      unexplained[pol]++;
      if (unexplained[pol] <= 8)
        $display(
            "tx %s: payload wrong and not erased at transmit position %0d, clear of noise",
            pol == 0 ? "X" : "Y",
            position
        );
    end
    if (wrong) begin
      wrong_count[pol]++;
      delivered_wrong[pol]++;
    end else if (position >= watch_from) begin
      watched_clean[pol]++;
    end
  endfunction

  // SLIPS ON PILOTS
  // A slip on a pilot is corrected at that pilot, so the payload of the interval that
  // the pilot closes leaves with the old rotation and nothing ahead of the pilot is
  // wrong. Each event keeps the payload of that interval and of the one after it.
  localparam int PILOT_SLIPS = 24;
  localparam int NEAR_SLIPS = 20;
  localparam int NEAR_OFFSETS[5] = '{0, -2, -4, 1, 3};  // turn against its pilot
  longint unsigned pilot_slip_at[$];  // symbol count of each slipped pilot
  int unsigned pilot_ahead_wrong[PILOT_SLIPS][2];
  int unsigned pilot_ahead_erased[PILOT_SLIPS][2];
  int unsigned pilot_after_wrong[PILOT_SLIPS][2];
  int unsigned pilot_after_erased[PILOT_SLIPS][2];

  function automatic void pilot_slip_symbol(int pol, longint position, bit erased, bit wrong);
    longint offset;
    foreach (pilot_slip_at[i]) begin
      offset = position - longint'(pilot_slip_at[i]);
      if (offset >= -(PILOT_PERIOD - 1) && offset < 0) begin
        if (erased) pilot_ahead_erased[i][pol]++;
        if (wrong) pilot_ahead_wrong[i][pol]++;
      end else if (offset > 0 && offset <= PILOT_PERIOD) begin
        if (erased) pilot_after_erased[i][pol]++;
        if (wrong) pilot_after_wrong[i][pol]++;
      end
    end
  endfunction

  function automatic void pilot_slip_report();
    int unsigned wrong_ahead;
    wrong_ahead = 0;
    $display("slips on pilots: symbol, ahead of the pilot wrong X/Y erased X/Y, %s",
             "after it wrong X/Y erased X/Y");
    foreach (pilot_slip_at[i]) begin
      $display("slips on pilots: %8d  %2d/%-2d %2d/%-2d  %2d/%-2d %2d/%-2d", pilot_slip_at[i],
               pilot_ahead_wrong[i][0], pilot_ahead_wrong[i][1], pilot_ahead_erased[i][0],
               pilot_ahead_erased[i][1], pilot_after_wrong[i][0], pilot_after_wrong[i][1],
               pilot_after_erased[i][0], pilot_after_erased[i][1]);
      wrong_ahead += pilot_ahead_wrong[i][0] + pilot_ahead_wrong[i][1];
    end
    require(wrong_ahead == 0, "no payload wrong and unerased ahead of a slipped pilot");
  endfunction

  // ROTATED RUNS
  // A run goes from a wrong payload symbol left unerased to the last such symbol before
  // more than RUN_GAP right ones in a row, on one polarization. Erased symbols neither
  // end nor extend it, because a rotation that goes on through an erased stretch is
  // still there when the erasure stops. The gap lets a run go on through the quarter
  // of an aliased rotation that lands on the sent quadrant. Its length is counted in
  // transmit positions, pilots and headers included.
  localparam int RUN_GAP = 8;
  localparam int RUN_LIMIT = 2 * PILOT_PERIOD;
  longint run_first[2];  // transmit position of the first wrong symbol, -1 outside a run
  longint run_last[2];
  int unsigned run_right[2];  // right symbols since run_last
  longint run_seen[2];  // latest kept payload position
  longint longest_run[2];
  int unsigned long_runs[2];  // runs longer than RUN_LIMIT

  function automatic void close_run(int pol);
    longint length;
    if (run_first[pol] < 0) return;
    length = run_last[pol] - run_first[pol] + 1;
    if (length > longest_run[pol]) longest_run[pol] = length;
    if (length > RUN_LIMIT) begin
      long_runs[pol]++;
      if (long_runs[pol] <= 8)
        $display(
            "tx %s: %0d positions rotated and not erased from transmit position %0d",
            pol == 0 ? "X" : "Y",
            length,
            run_first[pol]
        );
    end
    sweep_run(pol, run_first[pol], length);
    run_first[pol] = -1;
  endfunction

  // Symbols that were not kept, beyond a header, also end a run.
  function automatic void track_run(int pol, longint position, bit erased, bit wrong);
    if (run_first[pol] >= 0 && position - run_seen[pol] > HDR_LEN + 2) close_run(pol);
    run_seen[pol] = position;
    if (erased) return;
    if (!wrong) begin
      if (run_first[pol] >= 0) begin
        run_right[pol]++;
        if (run_right[pol] > RUN_GAP) close_run(pol);
      end
      return;
    end
    if (run_first[pol] < 0) run_first[pol] = position;
    run_last[pol]  = position;
    run_right[pol] = 0;
  endfunction

  // FRAME STATUS COUNTS
  // The counts of a step show in the clock after it, with o_valid. From 64 lanes up
  // aligned beat -1 holds reference 0, whose symbol comes from before reset and can
  // steer the slip state until lock, so the counts are compared from the first lock.
  localparam int COUNTS_LAG = 1;
  int unsigned frame_steps;
  bit counts_on;
  int unsigned double_counts;  // clocks with a count of 2 in the status
  bit frame_step_at[HISTORY];

  function automatic void check_frame_counts();
    model_t::frame_counts_t expected;
    expected = '{'{0, 0}, '{0, 0}};
    frame_step_at[slot(cycle, 0)] = unwrap_valid;
    if (frame_step_at[slot(cycle, COUNTS_LAG)]) begin
      if (model.frame.counts_q.size() == 0)
        mismatch("frame", frame_steps, -1, "status counts", "a model step", "none");
      expected = model.frame.counts_q.pop_front();
      frame_steps++;
    end
    if (frame_status.lock || LANES < PILOT_PERIOD) counts_on = 1'b1;
    if (!counts_on) return;
    for (int pol = 0; pol < 2; pol++) begin
      check_field("frame", frame_steps, pol, "status.slip", longint'(expected.slip[pol]),
                  longint'(frame_status.slip[pol]));
      check_field("frame", frame_steps, pol, "status.erased", longint'(expected.erased[pol]),
                  longint'(frame_status.erased[pol]));
      if (frame_status.slip[pol] == 2 || frame_status.erased[pol] == 2) double_counts++;
    end
  endfunction

  // Payload symbols per polarization between tuser[0] and tlast on the stream
  int unsigned sf_symbols, sf_complete, erased_delivered;
  bit sf_open;

  function automatic void count_superframe();
    if (tuser[0]) begin
      sf_open = 1'b1;
      sf_symbols = 0;
    end
    sf_symbols += $countones(tkeep) / 4;
    for (int slot = 0; slot < 2 * LANES; slot++)
    if (tkeep[2*slot] && tdata[SLOT_W*slot+SLOT_ERASE_BIT]) erased_delivered++;
    if (!tlast) return;
    if (sf_open && tkeep != 0) begin
      if (sf_symbols != PAYLOAD_PER_SF)
        mismatch("egress", count_stream, -1, "superframe symbols", $sformatf("%0d", PAYLOAD_PER_SF),
                 $sformatf("%0d", sf_symbols));
      sf_complete++;
    end
    sf_open = 1'b0;
  endfunction

  function automatic void compare_stream();
    model_t::stream_beat_t expected;
    if (model.egress.out_q.size() == 0)
      mismatch("egress", count_stream, -1, "tvalid", "no beat", "a beat");
    expected = model.egress.out_q.pop_front();
    void'(model.egress.write_q.pop_front());
    check_field("egress", count_stream, -1, "tlast", longint'(expected.last), longint'(tlast));
    count_superframe();
    check_field("egress", count_stream, -1, "tuser", longint'(expected.user), longint'(tuser));
    for (int slot = 0; slot < 2 * LANES; slot++) begin
      check_field("egress", count_stream, slot, "tkeep", longint'(expected.keep[2*slot+:2]),
                  longint'(tkeep[2*slot+:2]));
      if (expected.keep[2*slot])
        check_field("egress", count_stream, slot, "tdata",
                    longint'(expected.data[SLOT_W*slot+:SLOT_W]),
                    longint'(tdata[SLOT_W*slot+:SLOT_W]));
    end
    count_stream++;
  endfunction

  // SCENARIOS
  localparam int LEAD_IN = 3000;  // symbols before the first header
  localparam int SHIFT_REACH = 5;  // moves that frame follows from the pilots
  localparam int RELOCK_SYMBOLS = 1024 + 5 * LANES;  // relock time after a followed move
  int moved_by;  // symbols by which the shift scenario moves the stream

  // Symbol count at index s of superframe n, the first full one being 1
  function automatic longint unsigned symbol_at(int n, int s);
    return longint'(LEAD_IN) + longint'(n - 1) * SF_LEN + s;
  endfunction

  // At 80 lanes a block of the estimator spans five times the symbols, so the
  // estimate settles and lock is found two superframes later. The events and the
  // end of every scenario move by as much.
  localparam int EVENT_SF = LANES > 16 ? 5 : 3;

  function automatic void setup(string name);
    int permille, eighths, event_sf, moved, skew_symbols;
    longint unsigned first, reference;
    event_sf = EVENT_SF;
    watch_from = longint'(1) << 62;
    window_from = longint'(1) << 62;
    window_to = window_from;
    moved_by = 0;
    stim = new(seed);
    stim.if_rs = 0.03;
    stim.linewidth_rs = 0.001;
    stim.snr_db = 14.0;
    stim.bubble_rate = 1.0 / 140.0;
    stim.sf_start = SF_LEN - LEAD_IN;
    beats_to_send = int'(symbol_at(5, 1000) / LANES);
    stall_rate = 0.3;
    event_at = '1;
    event_done = 1'b0;
    if_target = 0.0;
    if ($value$plusargs("bubble_permille=%d", permille)) stim.bubble_rate = permille / 1000.0;
    case (name)
      "basic": ;
      "if_pos", "if_neg": begin
        stim.if_rs = name == "if_pos" ? 0.115 : -0.115;
        beats_to_send = int'(symbol_at(9, 1000) / LANES);
      end
      "phase": begin
        if (!$value$plusargs("phase_eighths=%d", eighths)) eighths = 0;
        stim.phase = real'(eighths) * 3.14159265358979 / 8.0;
        if (stim.phase < 0.0) stim.phase += 2.0 * 3.14159265358979;
        stim.y_phase = 0.0;
        stim.if_rs = 0.0;
        stim.linewidth_rs = 0.0;
        stim.snr_db = 300.0;
        stim.record = 1'b1;
        beats_to_send = int'(symbol_at(3, 2000) / LANES);
      end
      "fast": begin
        cfg.foe.fast_thresh = 10'd8;
        beats_to_send = int'(symbol_at(4, 2000) / LANES);
      end
      "aposteriori": begin
        cfg.foe.aposteriori = 1'b1;
        beats_to_send = int'(symbol_at(4, 2000) / LANES);
      end
      "step": begin
        stim.step_at = symbol_at(event_sf, 2000);
        stim.step_if_rs = -0.10;
        beats_to_send = int'(symbol_at(9, 1000) / LANES);
      end
      "slip_pilot": begin
        stim.slip_at.push_back(symbol_at(event_sf, HDR_LEN + 30 * PILOT_PERIOD + PILOT_PERIOD - 1));
        stim.slip_quadrants.push_back(1);
      end
      // Slips of either sign on pilots 40 intervals apart, across most of a superframe
      "slip_pilots": begin
        for (int i = 0; i < PILOT_SLIPS; i++) begin
          first = symbol_at(event_sf, HDR_LEN + (10 + 40 * i) * PILOT_PERIOD + PILOT_PERIOD - 1);
          stim.slip_at.push_back(first);
          stim.slip_quadrants.push_back(i % 2 == 0 ? 1 : -1);
          pilot_slip_at.push_back(first);
        end
      end
      // Carrier turns of 47 degrees, which make the receiver slip with a weak jump, on a
      // pilot and up to four symbols either side of it, alternating in sign
      "slip_near_pilots": begin
        stim.if_rs = 0.0;
        stim.linewidth_rs = 0.0;
        stim.snr_db = 30.0;
        for (int i = 0; i < NEAR_SLIPS; i++) begin
          first = symbol_at(event_sf, HDR_LEN + (10 + 40 * i) * PILOT_PERIOD + PILOT_PERIOD - 1);
          stim.turn_at.push_back(first + NEAR_OFFSETS[i%5]);
          stim.turn_rad.push_back((i % 2 == 0 ? 47.0 : -47.0) * 3.14159265358979 / 180.0);
          pilot_slip_at.push_back(first);
        end
      end
      "slip_end": begin
        stim.slip_at.push_back(symbol_at(event_sf, 65_480));
        stim.slip_quadrants.push_back(-1);
      end
      "slip_beat": begin
        stim.slip_at.push_back(beat_start(symbol_at(event_sf, HDR_LEN + 40 * PILOT_PERIOD + 20)));
        stim.slip_quadrants.push_back(1);
      end
      // A carrier turn just past 45 degrees flips the phase estimate the wrong way at
      // one weak symbol, which frame must localize. Just short of 45 degrees the
      // estimate follows, and two pilot errors around that weak symbol fake a
      // localized change that the third reference contradicts.
      "slip_weak", "slip_late": begin
        stim.if_rs = 0.0;
        stim.linewidth_rs = 0.0;
        stim.snr_db = 30.0;
        stim.turn_at.push_back(symbol_at(event_sf, HDR_LEN + 20 * PILOT_PERIOD + 30));
        stim.turn_rad.push_back((name == "slip_weak" ? 47.0 : 43.0) * 3.14159265358979 / 180.0);
        if (name == "slip_late") begin
          stim.error_at.push_back(symbol_at(event_sf, HDR_LEN + 20 * PILOT_PERIOD + PILOT_PERIOD - 1
                                  ));
          stim.error_at.push_back(symbol_at(event_sf, HDR_LEN + 21 * PILOT_PERIOD + PILOT_PERIOD - 1
                                  ));
        end
      end
      // Two such turns inside one interval leave two weak symbols and agreeing
      // references, so the interval must be erased whole.
      "slip_back_weak": begin
        stim.if_rs = 0.0;
        stim.linewidth_rs = 0.0;
        stim.snr_db = 30.0;
        stim.turn_at.push_back(symbol_at(event_sf, HDR_LEN + 50 * PILOT_PERIOD + 12));
        stim.turn_rad.push_back(47.0 * 3.14159265358979 / 180.0);
        stim.turn_at.push_back(symbol_at(event_sf, HDR_LEN + 50 * PILOT_PERIOD + 40));
        stim.turn_rad.push_back(-47.0 * 3.14159265358979 / 180.0);
      end
      "slip_back": begin
        stim.slip_at.push_back(symbol_at(event_sf, HDR_LEN + 50 * PILOT_PERIOD + 12));
        stim.slip_quadrants.push_back(1);
        stim.slip_at.push_back(symbol_at(event_sf, HDR_LEN + 50 * PILOT_PERIOD + 40));
        stim.slip_quadrants.push_back(-1);
      end
      "pilot_errors": begin
        stim.error_at.push_back(symbol_at(event_sf, HDR_LEN + 60 * PILOT_PERIOD + PILOT_PERIOD - 1
                                ));
        stim.error_at.push_back(symbol_at(event_sf, HDR_LEN + 61 * PILOT_PERIOD + PILOT_PERIOD - 1
                                ));
        stim.error_at.push_back(symbol_at(event_sf, HDR_LEN + 300 * PILOT_PERIOD + PILOT_PERIOD - 1
                                ));
      end
      // A laser step of 300 MHz, 0.0098 of the symbol rate, mid-superframe
      "freq_step_pos", "freq_step_neg": begin
        stim.step_at = symbol_at(event_sf, 30_000);
        stim.step_if_rs = stim.if_rs + (name == "freq_step_pos" ? 300.0 : -300.0) / 30_500.0;
        watch_from = longint'(pilot_after(stim.step_at, 2)) + 1;
        add_step(stim.step_at, name == "freq_step_pos" ? 300 : -300);
        beats_to_send = int'(symbol_at(event_sf + 2, 1000) / LANES);
      end
      // The stream moves in time by +shift=N symbols while frame is locked, announced in
      // the side data with +announce. Frame follows up to 5 from the pilots, and a
      // larger move costs a relock.
      "shift": begin
        if (!$value$plusargs("shift=%d", moved)) moved = 1;
        first = symbol_at(event_sf, 30_000);
        stim.shift_at.push_back(first);
        stim.shift_by.push_back(moved);
        moved_by = moved;
        watch_from = longint'(first) + moved;
        beats_to_send = int'(symbol_at(event_sf + 6, 1000) / LANES);
        // +again repeats the move 20,000 symbols later, beyond the delay room
        if (again) begin
          stim.shift_at.push_back(first + 20_000);
          stim.shift_by.push_back(moved);
          watch_from += longint'(20_000) + moved;
          beats_to_send = int'(symbol_at(event_sf + 7, 1000) / LANES);
        end else if (announce) begin
          window_from = longint'(first) - PILOT_PERIOD;
        end else if (moved >= -SHIFT_REACH && moved <= SHIFT_REACH) begin
          watch_from += RELOCK_SYMBOLS;
          window_from = watch_from;
        end else begin
          beats_to_send = int'(symbol_at(event_sf + 7, 1000) / LANES);
        end
        window_to = window_from + SF_LEN;
      end
      // A list of moves (+moves=1,-1,...) in the frame section's sign, positive when
      // symbols arrive again, three to a superframe. Frame follows each from the pilots,
      // or applies it from the side data with +announce.
      "moves": begin
        parse_moves();
        foreach (move_list[i]) begin
          first = symbol_at(event_sf + i / MOVES_PER_SF, MOVE_FIRST_S + (i % MOVES_PER_SF) *
                            MOVE_SPACING);
          stim.shift_at.push_back(first);
          stim.shift_by.push_back(-move_list[i]);
        end
        beats_to_send = int'(symbol_at(event_sf + (move_list.size() - 1) / MOVES_PER_SF + 1, 2000) /
                             LANES);
      end
      // The header of the superframe after the one that locks is sent as random symbols.
      "header_miss": begin
        stim.corrupt_sf = event_sf + 1;
        beats_to_send   = int'(symbol_at(event_sf + 3, 1000) / LANES);
      end
      // Two slips inside one beat that holds two references, then a slip in each of two
      // intervals whose decisions fall in one beat, unconfirmed and then confirmed.
      "slip_two": begin
        if (LANES <= PILOT_PERIOD) $fatal(1, "scenario slip_two needs more than 64 lanes");
        first = two_reference_beat(symbol_at(event_sf, HDR_LEN + 20 * PILOT_PERIOD));
        reference = first + reference_offset(first);
        stim.slip_at.push_back(first + (reference - first) / 2);
        stim.slip_at.push_back(reference + 20);
        first = two_reference_beat(symbol_at(event_sf, HDR_LEN + 200 * PILOT_PERIOD));
        reference = first + reference_offset(first);
        stim.slip_at.push_back(reference - PILOT_PERIOD - 40);
        stim.slip_at.push_back(reference - 30);
        repeat (4) stim.slip_quadrants.push_back(1);
      end
      // Carrier steps in both directions, each taken once the estimate and frame
      // have settled from the one before
      "sweep": begin
        stim.if_rs = real'(SWEEP_START_MHZ) / SYMBOL_RATE_MHZ;
        beats_to_send = '1;
      end
      "swap": stim.swap = 1'b1;
      "skew_pos": stim.skew = 8;
      "skew_neg": stim.skew = -8;
      "lock_loss", "reset", "reset_stall": begin
        event_at = symbol_at(event_sf, 30_000);
        beats_to_send = int'(symbol_at(7, 1000) / LANES);
      end
      "los": begin
        event_at = symbol_at(event_sf, 30_000);
        stim.dark_from = event_at;
        stim.dark_to = event_at + 20_000;
        beats_to_send = int'(symbol_at(7, 1000) / LANES);
      end
      default: $fatal(1, "unknown scenario %s", name);
    endcase
    // +skew=N delays output Y by N symbols in any scenario
    if ($value$plusargs("skew=%d", skew_symbols)) stim.skew = skew_symbols;
    if (name == "if_pos" || name == "if_neg" || name == "fast" || name == "aposteriori")
      if_target = stim.if_rs;
    // a restart at 80 lanes needs three more superframes before lock is found again
    if (LANES > 16 && beats_to_send != '1)
      beats_to_send += (event_at != '1 ? 5 : 2) * SF_LEN / LANES;
  endfunction

  // STEP SWEEP
  // Levels in MHz, one step to each. The named steps of 0.3, 1, 2, 3.5, 5 and 7 GHz go
  // up and back down about zero, and the steps between them move the carrier to the
  // lower level of the next pair.
  // A step waits until foe and frame have settled from the one before and then lands
  // between SWEEP_FIRST_S and SWEEP_LAST_S of a superframe whose header was found. A
  // step whose aftermath covers a header makes that superframe erased whole, and a
  // step inside such a superframe would show no rotated symbol whatever foe did.
  localparam real SYMBOL_RATE_MHZ = 30_500.0;
  localparam int SWEEP_START_MHZ = -150;
  localparam int SWEEP_STEPS = 17;
  localparam int SWEEP_MHZ[SWEEP_STEPS] = '{
      150,
      -150,
      -500,
      500,
      -500,
      -1000,
      1000,
      -1000,
      -1750,
      1750,
      -1750,
      -2500,
      2500,
      -2500,
      -3500,
      3500,
      -3500
  };
  localparam int SWEEP_QUIET_BEATS = 512;  // settled time before the next step
  localparam int SWEEP_WAIT_BEATS = 4 * SF_LEN / LANES + 2048;
  localparam int SWEEP_WINDOW = 64 * LANES;  // positions after a step that are counted
  // The payload ahead of the reach stays inside the superframe of the step.
  localparam int SWEEP_AHEAD = (REACH + 1) * LANES + DESKEW_MAX + STEP_BEFORE + STEP_BEFORE / 32 +
      HDR_LEN;
  localparam int SWEEP_FIRST_S = SWEEP_AHEAD > 4096 ? SWEEP_AHEAD : 4096;
  localparam int SWEEP_LAST_S = SF_LEN - SWEEP_WINDOW - 4096;

  int sweep_index;  // next step to take
  longint unsigned sweep_quiet_from;  // count from which foe and frame have been settled
  longint sweep_longest[SWEEP_STEPS][2];
  int unsigned sweep_long_runs[SWEEP_STEPS][2];
  int unsigned sweep_after_clean[SWEEP_STEPS][2];  // unerased payload in the window after it
  int unsigned sweep_after_wrong[SWEEP_STEPS][2];  // of which wrong
  int unsigned sweep_after_erased[SWEEP_STEPS][2];

  function automatic void sweep_symbol(int pol, longint position, bit erased, bit wrong);
    longint offset;
    if (scenario != "sweep") return;
    for (int i = sweep_index - 1; i >= 0 && i >= sweep_index - 2; i--) begin
      offset = position - longint'(step_at[i]);
      if (offset >= 0 && offset < SWEEP_WINDOW) begin
        if (erased) sweep_after_erased[i][pol]++;
        else sweep_after_clean[i][pol]++;
        if (!erased && wrong) sweep_after_wrong[i][pol]++;
      end
    end
  endfunction

  function automatic void sweep_run(int pol, longint first, longint length);
    int i;
    if (scenario != "sweep") return;
    i = step_of(first);
    if (i < 0) return;
    if (length > sweep_longest[i][pol]) sweep_longest[i][pol] = length;
    if (length > RUN_LIMIT) sweep_long_runs[i][pol]++;
  endfunction

  // The next step lands on a lane drawn at random in the next beat.
  function automatic void sweep_events();
    longint unsigned waited;
    int unsigned s;
    if (model.foe.settling || model.frame.state != 2) sweep_quiet_from = stim.count;
    if (sweep_index > 0) begin
      waited = stim.count - step_at[sweep_index-1];
      if (waited > longint'(SWEEP_WAIT_BEATS) * LANES)
        $fatal(
            1,
            "sweep: foe and frame not settled %0d symbols after step %0d",
            waited,
            sweep_index - 1
        );
    end
    if (stim.count < sweep_quiet_from + longint'(SWEEP_QUIET_BEATS) * LANES) return;
    s = index_at(stim.count);
    if (sweep_index < SWEEP_STEPS && (s < SWEEP_FIRST_S || s > SWEEP_LAST_S ||
                                      !model.frame.header_ok))
      return;
    if (sweep_index > 0 && stim.count < step_at[sweep_index-1] + longint'(SWEEP_QUIET_BEATS) *
        LANES)
      return;
    // The release after the last step can fall in the first payload interval of the next
    // superframe, when its erasure covered a header, so the run goes on until that
    // interval has left frame.
    if (sweep_index == SWEEP_STEPS) begin
      if (beats_to_send == '1)
        beats_to_send = sent + 64 + (SF_LEN + HDR_LEN + 2 * PILOT_PERIOD) / LANES + FRAME_DELAY;
      return;
    end
    if (stim.count >= stim.step_at) stim.if_rs = stim.step_if_rs;
    stim.step_at = stim.count + stim.next_u64() % LANES;
    stim.step_if_rs = real'(SWEEP_MHZ[sweep_index]) / SYMBOL_RATE_MHZ;
    add_step(
        stim.step_at,
        SWEEP_MHZ[sweep_index] - (sweep_index > 0 ? SWEEP_MHZ[sweep_index-1] : SWEEP_START_MHZ));
    $display("sweep: step %0d to %0d MHz at symbol %0d, input beat %0d", sweep_index,
             SWEEP_MHZ[sweep_index], stim.step_at, stim.step_at / LANES);
    sweep_index++;
  endfunction

  function automatic void sweep_report();
    int from;
    from = SWEEP_START_MHZ;
    $display("sweep: step (MHz), longest run X/Y, runs over %0d X/Y, %s", RUN_LIMIT,
             "and after the step unerased, wrong and erased X/Y");
    for (int i = 0; i < sweep_index; i++) begin
      $display("sweep: %6d to %6d  %4d/%-4d  %0d/%0d  %4d/%-4d %4d/%-4d %4d/%-4d", from,
               SWEEP_MHZ[i], sweep_longest[i][0], sweep_longest[i][1], sweep_long_runs[i][0],
               sweep_long_runs[i][1], sweep_after_clean[i][0], sweep_after_clean[i][1],
               sweep_after_wrong[i][0], sweep_after_wrong[i][1], sweep_after_erased[i][0],
               sweep_after_erased[i][1]);
      from = SWEEP_MHZ[i];
    end
  endfunction

  // Index of a symbol count
  function automatic int unsigned index_at(longint unsigned count);
    return int'((longint'(stim.sf_start) + count) % SF_LEN);
  endfunction

  // Count of the n-th pilot after a given count
  function automatic longint unsigned pilot_after(longint unsigned count, int n);
    while (n > 0) begin
      count++;
      if (sym_class(sf_index_t'(index_at(count))) == SYM_PILOT) n--;
    end
    return count;
  endfunction

  // Symbols from a count to the next reference
  function automatic longint unsigned reference_offset(longint unsigned count);
    return longint'(PILOT_PERIOD - 1 - index_at(count) % PILOT_PERIOD);
  endfunction

  // First count at or after a given one that starts a beat holding two references
  function automatic longint unsigned two_reference_beat(longint unsigned count);
    while (count % LANES != 0 || reference_offset(count) + PILOT_PERIOD >= LANES) count++;
    return count;
  endfunction

  // First symbol count at or after a given one that starts a beat and is no pilot
  function automatic longint unsigned beat_start(longint unsigned count);
    while (count % LANES != 0 || (count - LEAD_IN) % PILOT_PERIOD == PILOT_PERIOD - 1) count++;
    return count;
  endfunction

  // STREAM BACKPRESSURE
  // A leaky bucket keeps the stall pattern inside the FEC contract.
  function automatic logic next_tready();
    logic stall;
    stall_level = stall_level > STALL_LEAK ? stall_level - STALL_LEAK : 0.0;
    stall = stim.coin(stall_rate) && stall_level + 1.0 <= STALL_BURST;
    if (stall_force != 0) stall = stall_started && stall_level + 1.0 <= STALL_BURST;
    if (stall) stall_level += 1.0;
    return !stall;
  endfunction

  // DRIVER AND MONITORS
  task automatic drive_idle();
    eq_seen[slot(cycle, 0)] = 1'b0;
    eq_valid <= 1'b0;
    eq_tag   <= '0;
    eq_move  <= '0;
    eq_x     <= '0;
    eq_y     <= '0;
  endtask

  // LATENCY
  // Valid history at each unit input, by clock, and the count of foe output beats.
  bit eq_seen[HISTORY];
  bit foe_seen_valid[HISTORY];
  bit cpe_seen_valid[HISTORY];
  bit unwrap_seen_valid[HISTORY];
  int unsigned foe_beats[HISTORY];

  function automatic int slot(longint unsigned clock, int back);
    return int'((clock + HISTORY - back) % HISTORY);
  endfunction

  function automatic void clear_history();
    eq_seen = '{default: 0};
    foe_seen_valid = '{default: 0};
    cpe_seen_valid = '{default: 0};
    unwrap_seen_valid = '{default: 0};
    foe_beats = '{default: 0};
    frame_step_at = '{default: 0};
  endfunction

  function automatic void check_valid(string unit, logic expected, logic seen);
    if (expected !== seen)
      mismatch(unit, 0, -1, "valid timing", $sformatf("%b", expected), $sformatf("%b", seen));
  endfunction

  function automatic void check_latency();
    int now;
    now = slot(cycle, 0);
    foe_seen_valid[now] = foe_valid;
    cpe_seen_valid[now] = cpe_valid;
    unwrap_seen_valid[now] = unwrap_valid;
    foe_beats[now] = foe_beats[slot(cycle, 1)] + int'(foe_valid);
    check_valid("foe", eq_seen[slot(cycle, FOE_LATENCY)], foe_valid);
    check_valid("cpe", foe_seen_valid[slot(cycle, CPE_LATENCY)] && foe_beats[slot(cycle, CPE_LATENCY
                )] > CPE_LOOKAHEAD, cpe_valid);
    check_valid("unwrap", cpe_seen_valid[slot(cycle, UNWRAP_LATENCY)], unwrap_valid);
    check_valid("unwrap fb", cpe_seen_valid[slot(cycle, FB_LATENCY)], fb_valid);
    check_valid("frame", unwrap_seen_valid[slot(cycle, FRAME_LATENCY)], frame_valid);
  endfunction

  task automatic sample_outputs();
    check_latency();
    check_frame_counts();
    if (foe_valid) compare_foe();
    if (cpe_valid) compare_cpe();
    if (unwrap_valid) compare_unwrap();
    if (fb_valid) compare_fb();
    if (frame_valid) compare_frame();
  endtask

  // Kept payload in the erased window of an announced move, by transmit position. The
  // window runs from 5 positions before the first symbol of the new response to 4
  // positions past the last one dropped or copied.
  function automatic int unsigned move_window_kept(int pol);
    longint first;
    int unsigned kept;
    first = longint'(stim.shift_at[0]) - (moved_by < 0 ? -moved_by : 0);
    kept = 0;
    for (longint position = first - 5; position <= first + 4 + abs_value(moved_by); position++)
    if (is_payload(position) && outcome_at(pol, position) == OUTCOME_KEPT) kept++;
    return kept;
  endfunction

  // MOVE SEQUENCES
  // Every move lands where neither its erasure nor the payload checked after it reaches
  // a header. After the frame section's erased window of a move, every payload symbol of
  // the next MOVE_CHECKED positions must leave unerased at its own index.
  localparam int MOVES_PER_SF = 3;
  localparam int MOVE_FIRST_S = 10_000;
  localparam int MOVE_SPACING = 20_000;
  localparam int MOVE_CHECKED = 12_000;
  localparam int MOVE_BOUND_RUN = 3;  // references after the first moved one before the bound
  int move_list[$];
  longint move_truth[$][2];  // bound by truth per move and polarization, -1 until known
  localparam int MOVE_TRUTH_AFTER = 40 * PILOT_PERIOD;  // symbols sent past a move before it

  // The stimulus holds the bits of one superframe only, so the bound by truth is taken
  // while the move is recent.
  function automatic void move_events();
    longint start;
    while (move_truth.size() < move_list.size() &&
           stim.count > stim.shift_at[move_truth.size()] + MOVE_TRUTH_AFTER) begin
      start = longint'(stim.position_at(stim.shift_at[move_truth.size()] - 1)) + 1;
      move_truth.push_back('{bound_by_truth(0, start, move_list[move_truth.size()]),
                             bound_by_truth(1, start, move_list[move_truth.size()])});
    end
  endfunction

  function automatic void parse_moves();
    string text;
    int value, sign, digits;
    if (!$value$plusargs("moves=%s", text)) $fatal(1, "scenario moves needs +moves=N,N,...");
    value = 0;
    sign = 1;
    digits = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (digits == 0) $fatal(1, "+moves: empty entry in %s", text);
        move_list.push_back(sign * value);
        value = 0;
        sign = 1;
        digits = 0;
      end else if (text[i] == "-" && digits == 0) begin
        sign = -1;
      end else if (text[i] >= "0" && text[i] <= "9") begin
        value = value * 10 + int'(text[i] - "0");
        digits++;
      end else begin
        $fatal(1, "+moves: cannot read %s", text);
      end
    end
  endfunction

  // Transmit position nearest to a given one with index s
  function automatic longint position_of(int unsigned s, longint near);
    return near + wrap_signed(longint'(s) - longint'(index_at(longint'(near))), 16);
  endfunction

  function automatic int quadrant_of(logic [1:0] bits);
    return int'({bits[1], bits[1] ^ bits[0]});
  endfunction

  // The first reference from the third after the first moved one on whose home position
  // the moved data does not match the reference by chance. The section's bound lies at or
  // before it.
  function automatic longint bound_by_truth(int pol, longint start, int offset);
    longint reference;
    reference = start;
    while (index_at(longint'(reference)) % PILOT_PERIOD != PILOT_PERIOD - 1) reference++;
    reference += MOVE_BOUND_RUN * PILOT_PERIOD;
    while (stim.held(reference - offset) && stim.held(reference) &&
           quadrant_of(stim.bits_at(pol, reference - offset)) ==
           quadrant_of(stim.bits_at(pol, reference)))
      reference += PILOT_PERIOD;
    return reference;
  endfunction

  // Checks of move i on one polarization, the count of failures returned
  function automatic int unsigned check_move(int i, int pol, int entry);
    longint start, window_first, window_last, check_from, drop_first, bound, truth;
    longint first, switch_position;
    int offset, size;
    int unsigned kept_in_window, lost, failures;
    start = longint'(stim.position_at(stim.shift_at[i] - 1)) + 1;
    offset = move_list[i];
    size = offset < 0 ? -offset : offset;
    failures = 0;
    drop_first = 1;
    switch_position = 0;
    if (announce) begin
      first = start - (offset > 0 ? offset : 0);
      window_first = first - 5;
      window_last = first + 4 + size;
    end else begin
      if (entry < 0) begin
        $display("moves: move %0d of %0d on tx %0d at position %0d not realigned", i, offset,
                 pol, start);
        return 1;
      end
      if (model.frame.realigned_log[entry].offset != offset) begin
        $display("moves: move %0d of %0d on tx %0d realigned by %0d", i, offset, pol,
                 model.frame.realigned_log[entry].offset);
        failures++;
      end
      first = position_of(model.frame.realigned_log[entry].first, start);
      switch_position = position_of(model.frame.realigned_log[entry].switch_index, start);
      if (i >= move_truth.size()) begin
        $display("moves: move %0d has no bound by truth, the test ended too early", i);
        return 1;
      end
      truth = move_truth[i][pol];
      bound = first - 1;
      if (bound > truth) begin
        $display("moves: move %0d on tx %0d bound at position %0d, after %0d", i, pol, bound,
                 truth);
        failures++;
      end
      window_first = first;
      window_last = first + 4 + size;
      if (offset > 0) drop_first = switch_position - offset;
    end
    check_from = window_last + 1;
    kept_in_window = 0;
    for (longint position = window_first; position <= window_last; position++)
    if (is_payload(position) && outcome_at(pol, position) == OUTCOME_KEPT) kept_in_window++;
    lost = 0;
    for (longint position = check_from; position < check_from + MOVE_CHECKED; position++) begin
      if (!is_payload(position) || outcome_at(pol, position) == OUTCOME_KEPT) continue;
      if (!announce && offset > 0 && position >= drop_first && position < switch_position)
        continue;
      if (lost < 4)
        $display("moves: move %0d on tx %0d: payload at position %0d (s = %0d) not delivered unerased",
                 i, pol, position, index_at(longint'(position)));
      lost++;
    end
    $display("moves: %2d  %3d  tx %0d  at %8d  window %8d to %8d (%0d kept)  switch %8d  lost after it %0d",
             i, offset, pol, start, window_first, window_last, kept_in_window, switch_position,
             lost);
    if (kept_in_window != 0) failures++;
    if (lost != 0) failures++;
    return failures;
  endfunction

  function automatic void check_moves();
    int entry, seen[2];
    int unsigned failures;
    failures = 0;
    seen = '{0, 0};
    require(model.frame.lock_lost_events == 0, "frame lock held through every move");
    if (announce)
      require(model.frame.response_moves == move_list.size(), "every announced move applied");
    foreach (move_list[i])
    for (int pol = 0; pol < 2; pol++) begin
      // realigned moves are logged in order on each polarization
      entry = -1;
      seen[pol] = 0;
      if (!announce)
        foreach (model.frame.realigned_log[j])
        if (model.frame.realigned_log[j].pol == pol) begin
          if (seen[pol] == i) entry = j;
          seen[pol]++;
        end
      failures += check_move(i, pol, entry);
    end
    require(failures == 0, "every move realigned, with its payload unerased after the window");
  endfunction

  // ANNOUNCED MOVES
  // With +announce every move of the stream goes with the beat that holds its first
  // moved symbol, as a re-centre of the CD response sends it. A stream that skips
  // symbols has moved early, which is a negative move.
  bit announce;
  bit again;

  function automatic move_t announced_move(longint unsigned first);
    move_t move;
    move = '0;
    if (!announce) return move;
    foreach (stim.shift_at[i])
    if (stim.shift_at[i] >= first && stim.shift_at[i] < first + LANES) begin
      move.valid = 1'b1;
      move.symbols = 4'(-stim.shift_by[i]);
      move.lane = 8'(stim.shift_at[i] - first);
    end
    return move;
  endfunction

  task automatic drive_beat();
    eq_sample_t [LANES-1:0] x;
    eq_sample_t [LANES-1:0] y;
    move_t move;
    if (stim.coin(stim.bubble_rate)) begin
      drive_idle();
      model.push_bubble();
      return;
    end
    move = announced_move(stim.count);
    stim.next_beat(x, y);
    eq_seen[slot(cycle, 0)] = 1'b1;
    eq_valid <= 1'b1;
    eq_tag   <= tag_t'(sent);
    eq_move  <= move;
    eq_x     <= x;
    eq_y     <= y;
    model.push_beat(tag_t'(sent), x, y, move);
    sent++;
  endtask

  task automatic reset_chain(int clocks);
    rst_n <= 1'b0;
    drive_idle();
    foe_restart <= 1'b0;
    frame_restart <= 1'b0;
    dp_rst_req <= 1'b0;
    trunc_pending <= 1'b0;
    tready <= 1'b0;
    repeat (clocks) begin
      @(negedge clk);
      cycle++;
      if (foe_valid || cpe_valid || unwrap_valid || fb_valid || frame_valid || tvalid)
        mismatch("chain", 0, -1, "valid in reset", "0", "1");
    end
    model.reset();
    frame_steps = 0;
    counts_on = 1'b0;
    stall_force = 0;
    stall_started = 1'b0;
    sf_open = 1'b0;
    rst_n <= 1'b1;
    epoch = cycle + 1;
    last_accept = 0;
    stalled = 1'b0;
  endtask

  // EVENTS
  // The frame restart reaches the unit with the beats of its own clock, so the model
  // takes it now and the pin is pulsed when those beats arrive at pdsp_frame.
  longint unsigned frame_restart_at[$];
  longint unsigned event_at;
  bit event_done;
  longint unsigned reset_count;

  task automatic scenario_events();
    foe_restart   <= 1'b0;
    frame_restart <= 1'b0;
    if (frame_restart_at.size() != 0 && frame_restart_at[0] == cycle) begin
      frame_restart <= 1'b1;
      if (isolate) model.frame.restart();
      void'(frame_restart_at.pop_front());
    end
    if (scenario == "sweep") sweep_events();
    if (scenario == "moves") move_events();
    if (event_done || stim.count < event_at) return;
    event_done = 1'b1;
    case (scenario)
      "lock_loss", "los": begin
        foe_restart <= 1'b1;
        frame_restart_at.push_back(cycle + FRAME_INPUT_DELAY);
        restart_pending = 1'b1;
      end
      "reset": reset_pending = 1'b1;
      "reset_stall": stall_force = 40;
      default: ;
    endcase
  endtask

  // The reset under stall falls while a beat has been held for a while.
  int unsigned stall_force;
  bit stall_started;

  function automatic void stall_events();
    if (stall_force == 0) return;
    if (!stall_started && stall_level > STALL_BURST - real'(stall_force)) return;
    stall_started = 1'b1;
    if (stall_force > 1) stall_force--;
    else begin
      if (!tvalid) $fatal(1, "no beat presented when the reset under stall falls");
      reset_pending = 1'b1;
    end
  endfunction

  bit restart_pending;
  bit reset_pending;

  // Restarts act after the beat of their own clock.
  function automatic void model_events();
    if (!restart_pending) return;
    restart_pending = 1'b0;
    model.foe.restart();
    if (!isolate) model.frame.restart();
  endfunction

  // END OF TEST
  function automatic void final_checks();
    if (model.foe.out_q.size() != 0 || model.cpe.out_q.size() != 0 ||
        model.unwrap.out_q.size() != 0 || model.unwrap.fb_q.size() != 0 ||
        model.frame.out_q.size() != 0)
      mismatch("chain", 0, -1, "beats left in the model", "0", $sformatf(
               "%0d %0d %0d %0d %0d",
               model.foe.out_q.size(),
               model.cpe.out_q.size(),
               model.unwrap.out_q.size(),
               model.unwrap.fb_q.size(),
               model.frame.out_q.size()
               ));
    check_field("foe", count_foe, -1, "status.freq", longint'(freq_t'(model.foe.est >>> 8)),
                longint'(foe_status.freq));
    check_field("foe", count_foe, -1, "status.lock", longint'(model.foe.lock),
                longint'(foe_status.lock));
    check_field("unwrap", count_unwrap, -1, "status.snr_scale", longint'(model.unwrap.gain),
                longint'(unwrap_status.snr_scale));
    check_field("frame", count_frame, -1, "status.lock", longint'(model.frame.state == 2),
                longint'(frame_status.lock));
    check_field("frame", count_frame, -1, "status.swapped", longint'(model.frame.swapped),
                longint'(frame_status.swapped));
    for (int pol = 0; pol < 2; pol++) begin
      check_field("frame", count_frame, pol, "status.rotation",
                  longint'(model.frame.rotation_status(pol)), longint'(frame_status.rotation[pol]));
      check_field("frame", count_frame, pol, "status.skew", {59'b0, 5'(model.frame.skew[pol])},
                  longint'(frame_status.skew[pol]));
    end

    $display("beats compared: foe %0d, cpe %0d, unwrap %0d, feedback %0d, frame %0d, stream %0d",
             count_foe, count_cpe, count_unwrap, count_fb, count_frame, count_stream);
    $display("foe step flags: %0d of %0d beats, updates above the step level after settling %0d",
             foe_flagged, count_foe, model.foe.step_detections);
    $display(
        "model events: foe est %0d lock %0b bound restarts %0d, frame lock found %0d lost %0d, latest found at input beat %0d",
        model.foe.est, model.foe.lock, model.foe.bound_restarts, model.frame.lock_found_events,
        model.frame.lock_lost_events, model.frame.lock_found_step);
    $display(
        "stream: %0d complete superframes, %0d erased symbols; truth: %0d symbols, %0d rotated, %0d LLR sign errors",
        sf_complete, erased_delivered, truth_checked, rotation_errors, sign_errors);
    $display(
        "model events: slips %0d/%0d, localized %0d/%0d, late %0d/%0d, erased intervals %0d/%0d, undecided %0d",
        model.frame.slip_events[0], model.frame.slip_events[1], model.frame.localized_events[0],
        model.frame.localized_events[1], model.frame.late_events[0], model.frame.late_events[1],
        model.frame.erased_events[0], model.frame.erased_events[1], model.frame.undecided);
    close_interval(0);
    close_interval(1);
    close_run(0);
    close_run(1);
    if (scenario == "sweep") sweep_report();
    if (pilot_slip_at.size() != 0) pilot_slip_report();
    if (step_at.size() != 0) step_report();
    $display(
        "delivered payload: %0d/%0d wrong and not erased, in %0d/%0d intervals; from position %0d: %0d/%0d erased, %0d/%0d right",
        delivered_wrong[0], delivered_wrong[1], silent_intervals[0], silent_intervals[1],
        watch_from, watched_erased[0], watched_erased[1], watched_clean[0], watched_clean[1]);
    if (window_from < window_to)
      $display("payload erased from position %0d to %0d: %0d/%0d", window_from, window_to,
               window_erased[0], window_erased[1]);
    $display(
        "frame model: response moves %0d applied, %0d refused; doubts raised %0d/%0d; search moves %0d/%0d, realigned %0d/%0d",
        model.frame.response_moves, model.frame.refused_moves, model.frame.doubt_events[0],
        model.frame.doubt_events[1], model.frame.move_events[0], model.frame.move_events[1],
        model.frame.realigned_events[0], model.frame.realigned_events[1]);
    $display(
        "frame status: largest count of one step %0d in the model, %0d clocks with a count of 2",
        model.frame.max_count, double_counts);
    $display("rotated runs not erased: longest %0d/%0d positions, %0d/%0d longer than %0d",
             longest_run[0], longest_run[1], long_runs[0], long_runs[1], RUN_LIMIT);
    $display(
        "payload wrong and not erased where noise left the symbol %0.0f degrees clear: %0d/%0d",
        stim.clear_deg, unexplained[0], unexplained[1]);
    if (mismatches_seen != 0) $fatal(1, "%0d chain mismatches", mismatches_seen);
    check_scenario();
  endfunction

  // The scenario must have reached the state it was written for.
  function automatic void require(bit condition, string what);
    if (!condition) begin
      $error("scenario %s did not reach: %s", scenario, what);
      $fatal(1, "scenario not exercised");
    end
  endfunction

  function automatic void check_scenario();
    require(model.frame.lock_found_events >= 1, "frame lock");
    require(foe_flagged >= 1, "the foe step flag while settling from reset");
    require(model.frame.undecided == 0, "every kept symbol covered by a slip decision");
    require(sign_errors == 0, "every nonzero LLR sign agreeing with its decision");
    require(sf_complete >= 1, "a complete superframe on the stream");
    if (if_target != 0.0)
      require(abs_value(model.foe.est / 256 - longint'($rtoi(if_target * 65536.0))
              ) <= 128 && model.foe.lock, "the estimate captured and locked");
    case (scenario)
      "phase": begin
        require(truth_checked > 0 && rotation_errors == 0, "decisions exact up to one rotation");
        require(erased_delivered == 0, "no erasure");
      end
      "fast": require(model.foe.fast_updates >= 1, "a fast update");
      "step": require(model.foe.bound_restarts >= 1, "a bound restart");
      "slip_pilots":
      require(model.frame.slip_events[0] >= PILOT_SLIPS && model.frame.slip_events[1] >= PILOT_SLIPS,
              "every slip on a pilot accepted on both polarizations");
      // Noise decides whether the estimate follows a turn or slips, so about half of
      // the turns slip.
      "slip_near_pilots":
      require(model.frame.slip_events[0] >= NEAR_SLIPS / 4 &&
                  model.frame.slip_events[1] >= NEAR_SLIPS / 4 &&
                  model.frame.localized_events[0] >= 1 && model.frame.localized_events[1] >= 1,
              "a quarter of the turns taken as slips and one localized on both polarizations");
      "slip_pilot", "slip_end", "slip_beat":
      require(model.frame.slip_events[0] + model.frame.slip_events[1] >= 1, "a corrected slip");
      "slip_back": require(model.frame.erased_events[0] >= 1, "an erased interval");
      "slip_back_weak":
      require(model.frame.erased_events[0] >= 1 && model.frame.erased_events[1] >= 1,
              "an erased interval on both polarizations");
      "slip_weak":
      require(model.frame.localized_events[0] >= 1 && model.frame.localized_events[1] >= 1,
              "a slip localized on both polarizations");
      "slip_late":
      require(model.frame.late_events[0] >= 1 && model.frame.late_events[1] >= 1,
              "a localized change contradicted by its third reference");
      "pilot_errors":
      require(model.frame.erased_events[0] >= 2 && model.frame.erased_events[1] >= 2,
              "erased intervals around both pilot errors");
      "swap": require(model.frame.swapped, "the swap undone");
      "skew_pos": require(model.frame.skew[0] == -8, "a skew of -8 on tx X");
      "skew_neg": require(model.frame.skew[0] == 8, "a skew of 8 on tx X");
      "lock_loss", "los": require(model.frame.lock_found_events >= 2, "relock after the restart");
      "reset", "reset_stall": require(reset_count >= 1, "a reset under traffic");
      "freq_step_pos", "freq_step_neg": begin
        require(model.frame.lock_lost_events == 0, "frame lock held through the step");
        require(step_at.size() == 1, "the laser step");
        require(watched_clean[0] >= PAYLOAD_PER_SF / 2 && watched_clean[1] >= PAYLOAD_PER_SF / 2,
                "half a superframe of payload delivered after the flag");
      end
      "shift": begin
        require(watched_clean[0] >= PAYLOAD_PER_SF && watched_clean[1] >= PAYLOAD_PER_SF,
                "a superframe of payload delivered right after the stream moved");
        if (again) begin
          require(model.frame.response_moves == 1 && model.frame.refused_moves == 1,
                  "the first move applied and the second refused");
          require(model.frame.lock_lost_events >= 1 && model.frame.lock_found_events >= 2,
                  "lock lost at the refused move and found again");
        end else if (announce) begin
          require(model.frame.lock_lost_events == 0, "frame lock held through the announced move");
          require(model.frame.response_moves == 1, "the announced move applied");
          for (int pol = 0; pol < 2; pol++)
          require(move_window_kept(pol) == 0, $sformatf(
                  "every payload symbol of the window of the announced move erased on tx %0d", pol));
        end else if (moved_by >= -SHIFT_REACH && moved_by <= SHIFT_REACH) begin
          require(model.frame.lock_lost_events == 0, "frame lock held through the followed move");
          for (int pol = 0; pol < 2; pol++)
          require(window_erased[pol] == 0, $sformatf(
                  "no payload erased on tx %0d in the superframe from the relock time on (%0d)",
                  pol,
                  window_erased[pol]
                  ));
        end else begin
          require(model.frame.lock_lost_events >= 1 && model.frame.lock_found_events >= 2,
                  "lock lost and found again after the move beyond the search");
        end
      end
      "moves": check_moves();
      "header_miss": begin
        require(model.frame.lock_lost_events == 0, "frame lock held through the missed header");
        require(corrupt_kept[0] == PAYLOAD_PER_SF && corrupt_kept[1] == PAYLOAD_PER_SF,
                "the superframe of the missed header delivered");
      end
      "sweep": begin
        require(sweep_index == SWEEP_STEPS, "every step of the sweep");
      end
      "slip_two": begin
        require(model.frame.slip_events[0] >= 2 && model.frame.slip_events[1] >= 2,
                "both slip pairs corrected");
        require(double_counts >= 1, "a step with two decisions counted by the unit and the model");
      end
      default: ;
    endcase
    if (strict) begin
      require(silent_intervals[0] + silent_intervals[1] == 0,
              "no payload interval delivered wrong without erasure");
      require(unexplained[0] + unexplained[1] == 0,
              "no payload symbol clear of noise delivered wrong without erasure");
    end
    require(long_runs[0] + long_runs[1] == 0,
            "no rotated run left unerased over two pilot intervals");
    check_flag_episodes();
    check_steps();
  endfunction

  // STREAM TIMING AND PROTOCOL
  longint unsigned epoch;  // clock of the first input after the latest reset
  longint unsigned last_accept;
  bit stalled;
  logic [2*LANES*SLOT_W-1:0] stalled_data;
  logic [2*LANES*SLOT_W/8-1:0] stalled_keep;
  logic stalled_last;
  logic [1:0] stalled_user;

  function automatic void check_stream(logic ready);
    longint unsigned write, present;
    logic expected;
    expected = 1'b0;
    if (model.egress.write_q.size() != 0) begin
      write   = epoch + model.egress.write_q[0] + (isolate ? 0 : EGRESS_INPUT_DELAY);
      present = write + EGRESS_READ_DELAY;
      if (last_accept + 1 > present) present = last_accept + 1;
      expected = cycle >= present;
    end
    if (stalled && (!tvalid || tdata !== stalled_data || tkeep !== stalled_keep ||
                    tlast !== stalled_last || tuser !== stalled_user))
      mismatch("egress", count_stream, -1, "beat held under stall", "unchanged", "changed");
    check_valid("egress", expected, tvalid);
    stalled = tvalid && !ready;
    stalled_data = tdata;
    stalled_keep = tkeep;
    stalled_last = tlast;
    stalled_user = tuser;
    if (tvalid && ready) begin
      compare_stream();
      last_accept = cycle;
    end
  endfunction

  // ISOLATED UNITS
  // With +isolate every unit model takes the inputs that its RTL unit saw, so a
  // disagreement upstream does not hide the behaviour of the units behind it.
  bit isolate;
  bit strict;  // every scenario requires that nothing is delivered wrong without erasure

  function automatic void feed_models();
    model_t::foe_beat_t foe_beat;
    model_t::cpe_beat_t cpe_beat;
    model_t::unwrap_beat_t unwrap_beat;
    model_t::frame_beat_t frame_beat;
    if (foe_valid) begin
      foe_beat.side = foe_side;
      foe_beat.x = foe_x;
      foe_beat.y = foe_y;
      model.cpe.push_beat(foe_beat);
    end else begin
      model.cpe.push_bubble();
    end
    if (cpe_valid) begin
      cpe_beat.side = cpe_side;
      cpe_beat.x = cpe_x;
      cpe_beat.y = cpe_y;
      model.unwrap.push_beat(cpe_beat);
    end else begin
      model.unwrap.push_bubble();
    end
    if (unwrap_valid) begin
      unwrap_beat.side = unwrap_side;
      unwrap_beat.x = unwrap_x;
      unwrap_beat.y = unwrap_y;
      model.frame.push_beat(unwrap_beat);
    end else begin
      model.frame.push_bubble();
    end
    if (fb_valid) model.foe.push_fb(fb_x, fb_y);
    if (frame_valid) begin
      frame_beat.index = frame_index;
      frame_beat.x = frame_x;
      frame_beat.y = frame_y;
      model.egress.push_beat(frame_beat);
    end else begin
      model.egress.push_bubble();
    end
    model.forward();
  endfunction

  // One clock: check what the chain shows, then drive the next inputs.
  task automatic step(bit send);
    logic ready;
    @(negedge clk);
    cycle++;
    sample_outputs();
    stall_events();
    ready = next_tready();
    tready <= ready;
    check_stream(ready);
    if (reset_pending) begin
      reset_pending = 1'b0;
      reset_count++;
      clear_history();
      reset_chain(5);
      return;
    end
    if (isolate) feed_models();
    scenario_events();
    if (send) begin
      drive_beat();
      model_events();
    end else begin
      drive_idle();
      model.push_bubble();
    end
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    isolate = $test$plusargs("isolate");
    announce = $test$plusargs("announce");
    if (!$value$plusargs("mismatches=%d", mismatch_limit)) mismatch_limit = 1;
    again = $test$plusargs("again");
    strict = !$test$plusargs("allow_silent");
    wrong_key = '{-1, -1};
    run_first = '{-1, -1};
    track_steps = scenario inside {"sweep", "freq_step_pos", "freq_step_neg"};
    cfg = reset_cfg();
    setup(scenario);
    model = new(cfg);
    model.linked = !isolate;
    $display("tb_chain: scenario %s, LANES %0d, seed %0d, %0d beats%s", scenario, LANES, seed,
             beats_to_send, isolate ? ", units isolated" : "");
    cycle = 0;
    sent = 0;
    rotation_seen = '{-1, -1};
    stall_level = 0.0;
    reset_chain(8);
    while (sent < beats_to_send) step(1'b1);
    repeat (DRAIN_CLOCKS) step(1'b0);
    final_checks();
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $fatal(1, "cycle watchdog expired");
  end

endmodule
