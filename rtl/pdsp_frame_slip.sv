// Reference comparison, slip localization and per-interval decisions of one polarization.
module pdsp_frame_slip
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter logic [LFSR_W-1:0] SEED = SEED_X,
    parameter int RECORDS = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input rel_t i_rel_thresh,
    input rel_t i_loc_margin,
    input logic [3:0] i_erase_half,
    input logic i_step,
    input sf_index_t i_index,  // aligned beat
    input logic [LANES-1:0][1:0] i_dec,
    input rel_t [LANES-1:0] i_rel,
    input logic [LANES-1:0] i_jump,
    input logic [LANES-1:0] i_mark,
    input logic [LANES-1:0] i_move_mark,  // from the switch of a move to the end of its beat
    input logic i_taken,  // the lock machine takes this polarization's move in this clock
    input logic i_realign_room,  // a realignment range is free at the output
    input sf_index_t i_out_index,  // beat at the output stage in the next step
    output logic [LANES-1:0][1:0] o_rot,
    output logic [LANES-1:0] o_erase,
    output logic [LANES-1:0] o_current,  // the record belongs to the lane's interval
    output logic [1:0] o_rotation,
    output logic [1:0] o_slip,  // decisions with a change, 0 to 2
    output logic [1:0] o_erased,  // decisions erasing an interval, 0 to 2
    output logic o_move,
    output frame_shift_t o_shift,
    output logic o_header_agree,  // references at s = 127 and 191 agree
    output logic o_realign,
    output sf_index_t o_realign_from  // first s that leaves realigned
);

  localparam int REFS = SF_LEN / PILOT_PERIOD;
  localparam int REF_W = $clog2(REFS);
  localparam int OFF_W = $clog2(PILOT_PERIOD);
  localparam int SEGS = (LANES + PILOT_PERIOD - 2) / PILOT_PERIOD + 1;
  localparam int KEY_W = REL_W + 1;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int TREE = 1 << LANE_W;
  localparam int REC_W = $clog2(RECORDS);
  // A beat narrower than the search range limits the offsets to the neighbouring beats.
  localparam int SHIFT = (LANES < FRAME_SHIFT_MAX) ? LANES : FRAME_SHIFT_MAX;
  localparam int OFFSETS = 2 * SHIFT + 1;
  localparam int HOME = SHIFT;  // offset index of the locked position
  localparam int SPILL_W = (SHIFT > 1) ? $clog2(SHIFT) : 1;
  localparam int RUN_W = 4;
  localparam int SUSPECT_HOME = 3;  // home runs below this let another offset cast doubt
  localparam int NEAR = 5;  // symbols either side of a reference where a jump stops localization
  localparam int TRUST_RUN = 6;  // home run that makes the reference six back trusted
  localparam int DOUBT_EXIT_RUN = 3;  // home run that ends a doubt
  localparam int PROBATION = 8;  // decisions after a doubt in which any disagreement doubts again
  localparam int TAKEN_RUN = 3;  // home run after a taken move
  localparam int BOUND_REFS = 7;  // references before a request that can bound its move

  typedef logic [REFS-1:0][1:0] table_t;

  // Quadrants of the reference symbols, header symbols 63 and 127 first.
  function automatic table_t reference_quadrants(input logic [LFSR_W-1:0] seed);
    table_t quadrants;
    logic [LFSR_W-1:0] state;
    logic [1:0] bits;
    int m;
    state = seed;
    for (int j = 0; j < HDR_LEN + PILOTS_PER_SF; j++) begin
      bits = lfsr_symbol(state);
      m = -1;
      if (j == 63) m = 0;
      else if (j == HDR_LEN - 1) m = 1;
      else if (j >= HDR_LEN) m = j - HDR_LEN + 2;
      if (m >= 0) quadrants[m] = {bits[1], bits[1] ^ bits[0]};
      state = lfsr_advance(state);
    end
    return quadrants;
  endfunction

  localparam table_t REFERENCE = reference_quadrants(SEED);

  typedef struct packed {
    logic [KEY_W-1:0] key;
    logic [OFF_W-1:0] off;
    rel_t runner;  // smallest rel of the other symbols
    logic [1:0] weak_count;  // weak symbols, saturating at 2
    logic mark;  // a symbol of a flagged beat
    logic move_mark;  // a symbol from the switch of a move to the end of its beat
    logic [1:0] tail_jumps;  // jumps in the last NEAR symbols, saturating at 2
    logic head_jump;  // a jump in the first NEAR symbols
  } loc_t;

  typedef struct packed {
    logic [REF_W-1:0] ref_num;
    logic [1:0] old_rot;
    logic [1:0] new_rot;
    logic [OFF_W:0] split;  // first offset with the new rotation, 64 for none
    logic window;
    logic all;
  } record_t;

  localparam loc_t LOC_EMPTY = '{
      key: '1,
      off: '1,
      runner: '1,
      weak_count: 2'd0,
      mark: 1'b0,
      move_mark: 1'b0,
      tail_jumps: 2'd0,
      head_jump: 1'b0
  };

  function automatic logic [1:0] quadrant_of(input logic [1:0] dec);
    return {dec[1], dec[1] ^ dec[0]};
  endfunction

  function automatic rel_t least(input rel_t a, input rel_t b);
    return (b < a) ? b : a;
  endfunction

  function automatic loc_t merge(input loc_t early, input loc_t late);
    loc_t result;
    if (late.key < early.key) begin
      result = late;
      result.runner = least(late.runner, early.key[KEY_W-1:1]);
    end else begin
      result = early;
      result.runner = least(early.runner, late.key[KEY_W-1:1]);
    end
    result.weak_count = early.weak_count + late.weak_count;
    if (early.weak_count[1] || late.weak_count[1]) result.weak_count = 2'd2;
    result.mark = early.mark || late.mark;
    result.move_mark = early.move_mark || late.move_mark;
    result.tail_jumps = early.tail_jumps + late.tail_jumps;
    if (early.tail_jumps[1] || late.tail_jumps[1]) result.tail_jumps = 2'd2;
    result.head_jump = early.head_jump || late.head_jump;
    return result;
  endfunction

  // SEGMENTS AND REFERENCES
  // The localization of a beat takes three steps: the lane membership of each segment,
  // the lower levels of its merge tree, then the upper levels. The references and the
  // position search take the beat two steps ahead of the interval decisions.
  localparam int SPLIT = (LANE_W + 1) / 2;  // merge levels ahead of the tree register
  localparam int NODES = TREE >> SPLIT;

  loc_t [SEGS-1:0] seg_nxt, seg_r;
  loc_t [SEGS-1:0][NODES-1:0] node_nxt, node_r;
  logic [SEGS-1:0][LANES-1:0] member_nxt, member_r;
  rel_t [LANES-1:0] lane_rel_r;
  logic [LANES-1:0] lane_jump_r;
  logic [LANES-1:0] lane_weak_r;
  logic [LANES-1:0] lane_mark_r;
  logic [LANES-1:0] lane_move_mark_r;
  logic [OFF_W-1:0] lane_off_r;
  logic [SEGS-1:0] present_nxt, present_r;
  logic [SEGS-1:0] closed_nxt, closed_r;
  logic [SEGS-1:0][1:0] err_nxt, err_r;
  logic [SEGS-1:0][1:0] known_nxt, known_r;  // quadrant of the segment's reference
  logic [SEGS-1:0] ref_marked_nxt, ref_marked_r;  // the reference is at or after a switch
  logic [REF_W-1:0] first_ref_r;
  logic [SHIFT-1:0][1:0] dec_tail_r;  // last decisions of the beat before
  logic [SEGS-1:0][OFFSETS-1:0][1:0] early_err_nxt, early_err_r;  // errors within reach
  logic [SEGS-1:0][OFFSETS-1:0] spill_nxt, spill_r;  // the symbol is in the next beat
  logic [SEGS-1:0][OFFSETS-1:0][SPILL_W-1:0] spill_lane_nxt, spill_lane_r;
  logic moved_r;  // the registered beat follows a move

  // Lane positions are worked out in narrow arithmetic, because the segment membership
  // fans out to every leaf of the merge trees.
  localparam int POS_W = $clog2(PILOT_PERIOD + TREE);
  localparam int SEG_W = POS_W - OFF_W;
  logic [TREE-1:0][SEG_W-1:0] lane_seg;  // segment of each lane in this beat
  logic [TREE-1:0] lane_ref;  // the lane holds a reference
  logic [SEG_W-1:0] seg_present;  // segments up to this one start in the beat
  logic [SEG_W-1:0] seg_closed;  // segments below this one end in the beat

  always_comb begin
    logic [POS_W-1:0] pos;
    for (int i = 0; i < TREE; i++) begin
      pos = POS_W'(i_index[OFF_W-1:0]) + POS_W'(i);
      lane_seg[i] = pos[POS_W-1:OFF_W];
      lane_ref[i] = &pos[OFF_W-1:0];
    end
    pos = POS_W'(i_index[OFF_W-1:0]) + POS_W'(LANES - 1);
    seg_present = pos[POS_W-1:OFF_W];
    pos = POS_W'(i_index[OFF_W-1:0]) + POS_W'(LANES);
    seg_closed = pos[POS_W-1:OFF_W];
  end

  // Membership and references
  always_comb begin
    for (int g = 0; g < SEGS; g++) begin
      logic [REF_W-1:0] ref_num;
      logic [1:0] quadrant;
      present_nxt[g] = SEG_W'(g) <= seg_present;
      closed_nxt[g]  = SEG_W'(g) < seg_closed;
      for (int i = 0; i < LANES; i++) member_nxt[g][i] = lane_seg[i] == SEG_W'(g);

      ref_num  = i_index[SF_W-1:OFF_W] + REF_W'(g);
      // at most one lane is the reference, so an OR of its selected quadrant is shallow
      quadrant = 2'b00;
      for (int i = 0; i < LANES; i++) begin
        quadrant = quadrant | ({2{lane_ref[i] && member_nxt[g][i]}} &
            {i_dec[i][1], i_dec[i][1] ^ i_dec[i][0]});
      end
      known_nxt[g] = REFERENCE[ref_num];
      err_nxt[g] = quadrant - known_nxt[g];
      ref_marked_nxt[g] = 1'b0;
      for (int i = 0; i < LANES; i++) begin
        if (lane_ref[i] && member_nxt[g][i] && i_move_mark[i]) ref_marked_nxt[g] = 1'b1;
      end
    end
  end

  // Offset errors a step ahead
  // Each offset's lane select is taken here, beside the reference select, so that the
  // position search itself only compares and counts. Symbols past the end of this beat
  // arrive with the next one and are picked from it in the search step.
  always_comb begin
    logic [SHIFT+LANES-1:0][1:0] reach;  // tail of the beat before, then this beat
    for (int j = 0; j < SHIFT; j++) reach[j] = dec_tail_r[j];
    for (int i = 0; i < LANES; i++) reach[SHIFT+i] = i_dec[i];
    for (int g = 0; g < SEGS; g++) begin
      int last;
      last = (g + 1) * PILOT_PERIOD - 1 - int'(i_index[OFF_W-1:0]);
      if (last > LANES - 1) last = LANES - 1;
      for (int o = 0; o < OFFSETS; o++) begin
        early_err_nxt[g][o] = '0;
        spill_nxt[g][o] = 1'b0;
        spill_lane_nxt[g][o] = '0;
        if (last + o < SHIFT + LANES) begin
          early_err_nxt[g][o] = quadrant_of(reach[last+o]) - known_nxt[g];
        end else begin
          spill_nxt[g][o] = 1'b1;
          spill_lane_nxt[g][o] = SPILL_W'(last + o - SHIFT - LANES);
        end
      end
    end
  end

  // Lower levels of the merge trees
  always_comb begin
    for (int g = 0; g < SEGS; g++) begin
      loc_t tree[TREE];
      for (int i = 0; i < TREE; i++) begin
        tree[i] = LOC_EMPTY;
        if (i < LANES && member_r[g][i]) begin
          tree[i].key = {lane_rel_r[i], ~lane_jump_r[i]};
          tree[i].off = OFF_W'(int'(lane_off_r) + i);
          tree[i].weak_count = {1'b0, lane_weak_r[i]};
          tree[i].mark = lane_mark_r[i];
          tree[i].move_mark = lane_move_mark_r[i];
          tree[i].tail_jumps = {1'b0, lane_jump_r[i] && int'(tree[i].off) >= PILOT_PERIOD - NEAR};
          tree[i].head_jump = lane_jump_r[i] && int'(tree[i].off) < NEAR;
        end
      end
      for (int width = TREE / 2; width >= NODES; width = width / 2) begin
        for (int i = 0; i < width; i++) tree[i] = merge(tree[2*i], tree[2*i+1]);
      end
      for (int i = 0; i < NODES; i++) node_nxt[g][i] = tree[i];
    end
  end

  // Upper levels
  always_comb begin
    for (int g = 0; g < SEGS; g++) begin
      loc_t tree[NODES];
      for (int i = 0; i < NODES; i++) tree[i] = node_r[g][i];
      for (int width = NODES / 2; width >= 1; width = width / 2) begin
        for (int i = 0; i < width; i++) tree[i] = merge(tree[2*i], tree[2*i+1]);
      end
      seg_nxt[g] = tree[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      member_r <= member_nxt;
      lane_rel_r <= i_rel;
      lane_jump_r <= i_jump;
      lane_mark_r <= i_mark;
      lane_move_mark_r <= i_move_mark;
      for (int i = 0; i < LANES; i++) lane_weak_r[i] <= i_rel[i] < i_rel_thresh;
      lane_off_r <= i_index[OFF_W-1:0];
      node_r <= node_nxt;
      seg_r <= seg_nxt;
      err_r <= err_nxt;
      known_r <= known_nxt;
      ref_marked_r <= ref_marked_nxt;
      first_ref_r <= i_index[SF_W-1:OFF_W];
      dec_tail_r <= i_dec[LANES-1-:SHIFT];
      early_err_r <= early_err_nxt;
      spill_r <= spill_nxt;
      spill_lane_r <= spill_lane_nxt;
    end
  end

  // The beat seen in the first step after reset was formed before it, index included, so
  // none of its references may reach the decisions.
  logic started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      present_r <= '0;
      closed_r  <= '0;
      moved_r   <= 1'b0;
    end else if (i_step) begin
      started_r <= 1'b1;
      present_r <= started_r ? present_nxt : '0;
      closed_r  <= started_r ? closed_nxt : '0;
      moved_r   <= |i_move_mark;
    end
  end

  // POSITION SEARCH
  typedef struct packed {
    logic present;
    logic closed;
    logic [1:0] err;
    logic move;
    logic suspect;
    logic pending;  // pending after this reference
    logic garbled;  // three references in a row that no single event explains
    logic [3:0] home_run;
    logic skipped;  // between a request and its switch, left out of the search
    logic [1:0] err_move;  // error at the offset of the latest request
  } search_t;

  logic pending_r, pending_nxt;  // a move was asked for and its first beat is still to come
  logic [OFFSETS-1:0][1:0] offset_err_r, offset_err_nxt;  // latest error at each offset
  logic [OFFSETS-1:0][RUN_W-1:0] run_r, run_nxt;  // agreeing errors in a row at each offset
  logic [1:0] home_before_r, home_before_nxt;  // home error two references back
  logic [1:0] changes_r, changes_nxt;  // the last two home references differed from theirs
  search_t [SEGS-1:0] search_nxt;
  logic move_nxt;
  frame_shift_t shift_nxt;
  logic [1:0] move_err_r, move_err_nxt;  // error at the offset of the latest request
  logic [OFFSETS-1:0][1:0] offset_err_base;
  logic [OFFSETS-1:0][RUN_W-1:0] run_base;

  // A taken move hands the home position a short run on the error of its new offset.
  always_comb begin
    offset_err_base = offset_err_r;
    run_base = run_r;
    if (i_taken) begin
      offset_err_base[HOME] = move_err_r;
      run_base[HOME] = RUN_W'(TAKEN_RUN);
    end
  end

  always_comb begin
    frame_shift_t shift_now;
    pending_nxt = pending_r;
    offset_err_nxt = offset_err_base;
    run_nxt = run_base;
    move_err_nxt = move_err_r;
    shift_now = o_shift;
    home_before_nxt = home_before_r;
    changes_nxt = changes_r;
    move_nxt = 1'b0;
    shift_nxt = '0;

    for (int g = 0; g < SEGS; g++) begin
      logic move;
      logic suspect;
      logic change;
      logic garbled;
      logic [OFFSETS-1:0][1:0] offset_now;
      logic skipped;
      logic [1:0] err_move;
      for (int o = 0; o < OFFSETS; o++) begin
        offset_now[o] = spill_r[g][o] ? quadrant_of(i_dec[spill_lane_r[g][o]]) - known_r[g] :
            early_err_r[g][o];
      end
      move = 1'b0;
      suspect = 1'b0;
      change = 1'b0;
      garbled = 1'b0;
      skipped = 1'b0;
      err_move = '0;

      // References between a request and its switch sit at the old alignment, so they are
      // left out. Doubt is cast by any longer run, compared side by side rather than
      // through a maximum.
      if (present_r[g] && closed_r[g] && ref_marked_r[g]) pending_nxt = 1'b0;
      if (present_r[g] && closed_r[g] && pending_nxt) skipped = 1'b1;
      if (present_r[g] && closed_r[g] && !skipped) begin
        change = offset_now[HOME] != offset_err_nxt[HOME];
        garbled = change && changes_nxt[0] &&
            (changes_nxt[1] || offset_now[HOME] != home_before_nxt);
        home_before_nxt = offset_err_nxt[HOME];
        changes_nxt = {changes_nxt[0], change};
        for (int o = 0; o < OFFSETS; o++) begin
          if (offset_now[o] != offset_err_nxt[o]) run_nxt[o] = '0;
          else if (run_nxt[o] != '1) run_nxt[o] = run_nxt[o] + 1'b1;
          offset_err_nxt[o] = offset_now[o];
        end
        for (int o = 0; o < OFFSETS; o++) begin
          if (o != HOME && int'(run_nxt[HOME]) < SUSPECT_HOME && run_nxt[o] > run_nxt[HOME])
            suspect = 1'b1;
        end
        if (!pending_nxt && int'(run_nxt[HOME]) < FRAME_MOVE_RUN) begin
          for (int n = 1; n <= SHIFT; n++) begin
            if (!move && int'(run_nxt[HOME-n]) >= FRAME_MOVE_RUN) begin
              move = 1'b1;
              shift_nxt = frame_shift_t'(-n);
            end
            if (!move && int'(run_nxt[HOME+n]) >= FRAME_MOVE_RUN) begin
              move = 1'b1;
              shift_nxt = frame_shift_t'(n);
            end
          end
        end
        if (move) begin
          run_nxt = '0;
          changes_nxt = '0;
          pending_nxt = 1'b1;
          move_nxt = 1'b1;
          shift_now = shift_nxt;
        end
      end
      for (int o = 0; o < OFFSETS; o++) begin
        if (o - HOME == int'(shift_now)) err_move = offset_now[o];
      end
      if (move) move_err_nxt = err_move;

      search_nxt[g] = '{
          present: present_r[g],
          closed: closed_r[g],
          err: err_r[g],
          move: move,
          suspect: suspect,
          pending: pending_nxt,
          garbled: garbled,
          home_run: run_nxt[HOME],
          skipped: skipped,
          err_move: err_move
      };
    end
    if (moved_r) pending_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      offset_err_r <= '0;
      run_r <= '0;
      home_before_r <= '0;
      changes_r <= '0;
      move_err_r <= '0;
      o_move <= 1'b0;
      o_shift <= '0;
    end else begin
      if (i_step) begin
        pending_r <= pending_nxt;
        offset_err_r <= offset_err_nxt;
        run_r <= run_nxt;
        home_before_r <= home_before_nxt;
        changes_r <= changes_nxt;
        move_err_r <= move_err_nxt;
      end else begin
        offset_err_r <= offset_err_base;
        run_r <= run_base;
      end
      o_move <= i_step && move_nxt;
      if (i_step && move_nxt) o_shift <= shift_nxt;
    end
  end

  // The search results and the live thresholds of a beat wait two steps for its trees.
  search_t [1:0][SEGS-1:0] search_r;
  logic [REF_W-1:0] search_ref_r;
  logic [SEGS-1:0][REF_W-1:0] ref_num_r;  // reference that closes each segment
  rel_t [1:0] rel_thresh_r;
  rel_t [1:0] loc_margin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_r <= '0;
    end else if (i_step) begin
      search_r <= {search_r[0], search_nxt};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      search_ref_r <= first_ref_r;
      for (int g = 0; g < SEGS; g++) ref_num_r[g] <= search_ref_r + REF_W'(g) - 1'b1;
      rel_thresh_r <= {rel_thresh_r[0], i_rel_thresh};
      loc_margin_r <= {loc_margin_r[0], i_loc_margin};
    end
  end

  // DECISIONS
  logic [1:0] accepted_r, accepted_nxt;
  logic [1:0] last_err_r, last_err_nxt;
  logic erase_next_r, erase_next_nxt;  // erase the next interval whole
  logic erase_was_r, erase_was_nxt;  // erase_next at the decision before
  logic weak_before_r, weak_before_nxt;  // the interval before the latest one has a weak symbol
  logic tentative_r, tentative_nxt;  // the decision before localized a change
  logic hold_r, hold_nxt;  // erase until two references agree
  logic doubt_r, doubt_nxt;  // the alignment may be gone, erase until the home run is long
  logic [REF_W-1:0] trust_r, trust_nxt;  // latest reference known to be at the home position
  logic [3:0] probation_r, probation_nxt;
  logic realign_r, realign_nxt;  // releasing realigned intervals up to the switch
  logic realigned_r, realigned_nxt;  // the latest move was realigned
  logic taken_r, taken_nxt;  // the latest move was taken and is still to be decided
  logic [BOUND_REFS-1:0][1:0] home_r, home_nxt;  // home errors of the references, latest first
  logic [BOUND_REFS-1:0] marked_r, marked_nxt;  // step marks of the intervals decided
  loc_t open_r, open_nxt;
  loc_t done_r, done_nxt;  // latest complete interval
  record_t [RECORDS-1:0] record_r, record_nxt;
  logic [1:0] slip_nxt, erased_nxt;
  logic header_agree_nxt;
  logic realign_out_nxt;
  sf_index_t realign_from_nxt;

  // A move mark holds the decisions unless its move was realigned.
  function automatic logic held_mark(input logic step_mark, input logic move_mark,
                                     input logic realigned);
    return step_mark || (move_mark && !realigned);
  endfunction
  logic [SEGS-1:0] bypass_prev_nxt, bypass_prev_r;  // the decision erased the interval before
  logic [SEGS-1:0][REC_W-1:0] bypass_slot_nxt, bypass_slot_r;
  logic [SEGS-1:0] bypass_range_nxt, bypass_range_r;  // the decision erased after the trusted one
  logic [SEGS-1:0][REF_W-1:0] bypass_trust_nxt, bypass_trust_r;
  logic [SEGS-1:0][REF_W-1:0] bypass_top_nxt, bypass_top_r;

  // RECORD DISTANCES
  // The ranges that a decision erases or rewrites end at its own reference, at the bound of
  // a move or at the trusted reference, so every record is placed by its distance back from
  // each segment's reference, from registered values beside the decisions. A decision then
  // picks among ready comparisons rather than subtracting from a trusted reference that an
  // earlier segment of the same step may have just moved.
  localparam int BACK_W = $clog2(BOUND_REFS + SEGS);
  logic [SEGS-1:0][RECORDS-1:0][REF_W-1:0] distance;
  logic [SEGS-1:0][REF_W-1:0] trust_reach;  // back from the segment to the registered trust
  logic [SEGS-1:0][RECORDS-1:0] within_trust;  // after the registered trust

  always_comb begin
    for (int g = 0; g < SEGS; g++) begin
      trust_reach[g] = ref_num_r[g] - trust_r;
      for (int r = 0; r < RECORDS; r++) begin
        distance[g][r] = ref_num_r[g] - record_r[r].ref_num;
        for (int e = 0; e <= g; e++) begin
          if (search_r[1][e].present && search_r[1][e].closed &&
              ref_num_r[e][REC_W-1:0] == REC_W'(r))
            distance[g][r] = REF_W'(g - e);
        end
        within_trust[g][r] = distance[g][r] < trust_reach[g];
      end
    end
  end

  always_comb begin
    logic trust_moved;  // an earlier segment of this step moved the trusted reference
    logic [BACK_W-1:0] trust_back;  // and this is its distance back from the segment
    trust_moved = 1'b0;
    trust_back = '0;
    accepted_nxt = accepted_r;
    last_err_nxt = last_err_r;
    erase_next_nxt = erase_next_r;
    erase_was_nxt = erase_was_r;
    weak_before_nxt = weak_before_r;
    tentative_nxt = tentative_r;
    hold_nxt = hold_r;
    doubt_nxt = doubt_r;
    trust_nxt = trust_r;
    probation_nxt = probation_r;
    realign_nxt = realign_r;
    realigned_nxt = realigned_r;
    taken_nxt = taken_r || i_taken;
    home_nxt = home_r;
    marked_nxt = marked_r;
    open_nxt = open_r;
    done_nxt = done_r;
    record_nxt = record_r;
    slip_nxt = 2'd0;
    erased_nxt = 2'd0;
    header_agree_nxt = o_header_agree;
    realign_out_nxt = 1'b0;
    realign_from_nxt = o_realign_from;
    bypass_prev_nxt = '0;
    bypass_slot_nxt = '0;
    bypass_range_nxt = '0;
    bypass_trust_nxt = '0;
    bypass_top_nxt = '0;

    for (int g = 0; g < SEGS; g++) begin
      search_t found;
      loc_t whole;
      logic [1:0] err;
      logic disagree;
      logic confirm;
      logic lone;
      logic has_weak;
      logic single;
      logic localized;
      logic unconfirmed;
      logic hold;
      logic settled;
      logic near_clear;
      logic trigger;
      logic on_home;
      logic stepping;  // a decision of the realignment
      logic released;
      logic realign;
      logic bounded;
      logic [BACK_W-1:0] back;  // distance of the bound back from the segment's reference
      logic [REF_W-1:0] bound;
      logic [REF_W-1:0] room;  // intervals after the trusted one that a realignment erases
      logic erase_room;
      logic behind;  // the record lies after the trusted reference
      logic done_held;
      record_t rec;
      found = search_r[1][g];
      whole = merge(open_nxt, seg_r[g]);
      err = found.err;
      disagree = 1'b0;
      confirm = 1'b0;
      lone = 1'b0;
      has_weak = 1'b0;
      single = 1'b0;
      localized = 1'b0;
      unconfirmed = 1'b0;
      hold = 1'b0;
      settled = 1'b0;
      near_clear = 1'b0;
      trigger = 1'b0;
      on_home = 1'b0;
      stepping = 1'b0;
      released = 1'b0;
      realign = 1'b0;
      bounded = 1'b0;
      back = '0;
      bound = '0;
      room = '0;
      erase_room = 1'b0;
      behind = 1'b0;
      done_held = 1'b0;
      rec = '0;

      if (found.present && found.closed) begin
        rec.ref_num = ref_num_r[g];
        stepping = realign_nxt;
        if (stepping && found.skipped) err = found.err_move;
        has_weak = done_nxt.key[KEY_W-1:1] < rel_thresh_r[1];
        single = done_nxt.weak_count == 2'd1 &&
            {1'b0, done_nxt.runner} >= {1'b0, done_nxt.key[KEY_W-1:1]} + {1'b0, loc_margin_r[1]};

        // Bound of a taken move: the first of the seven references before the request whose
        // home error differs from the error of the new offset, or the latest interval with
        // a step mark after it.
        if (found.move && taken_nxt && i_realign_room) begin
          for (int j = 0; j < BOUND_REFS; j++) begin
            if (home_nxt[j] != found.err_move) begin
              bounded = 1'b1;
              back = BACK_W'(j);
            end
          end
          for (int j = BOUND_REFS - 2; j >= 0; j--) begin
            if (marked_nxt[j] && int'(back) > j) back = BACK_W'(j + 1);
          end
          if (done_nxt.mark) back = '0;
          realign = bounded;
        end
        bound = rec.ref_num - REF_W'(back);
        done_held = held_mark(done_nxt.mark, done_nxt.move_mark, realigned_nxt || realign);

        if (!stepping) begin
          disagree = last_err_nxt != accepted_nxt;
          confirm = disagree && (err == last_err_nxt);
          lone = disagree && !confirm;
          localized = confirm && single && !weak_before_nxt &&
              whole.key[KEY_W-1:1] >= rel_thresh_r[1] && !held_mark(
              whole.mark, whole.move_mark, realigned_nxt) && !erase_next_nxt && !erase_was_nxt;
          // A slip on a reference shows its jump near that reference, so no other symbol
          // may take the change unless the only nearby jump is the candidate itself.
          near_clear = !whole.head_jump && (done_nxt.tail_jumps == 2'd0 ||
              (done_nxt.tail_jumps == 2'd1 && !done_nxt.key[0] &&
              int'(done_nxt.off) >= PILOT_PERIOD - NEAR));
          localized = localized && near_clear;
          unconfirmed = tentative_nxt && err != accepted_nxt;
          on_home = err == accepted_nxt && int'(found.home_run) >= TRUST_RUN;
          trigger = (found.garbled || (probation_nxt != '0 && err != accepted_nxt)) &&
              !hold_nxt && !doubt_nxt && !found.move && !done_held;
          hold = hold_nxt || doubt_nxt || trigger || (found.move && !realign) || done_held;
        end else begin
          released = last_err_nxt == accepted_nxt && err == accepted_nxt && !done_nxt.mark &&
              !(has_weak && !single);
          hold = !released;
        end
        settled = hold && !found.move && !found.pending && !done_held &&
            !held_mark(whole.mark, whole.move_mark, realigned_nxt) && err == last_err_nxt &&
            (!(doubt_nxt || trigger) || int'(found.home_run) >= DOUBT_EXIT_RUN);
        rec.old_rot = accepted_nxt;
        rec.new_rot = (confirm && !hold) ? last_err_nxt : accepted_nxt;
        rec.split = (!confirm || hold) ? (OFF_W + 1)'(PILOT_PERIOD) :
            localized ? {1'b0, done_nxt.off} : '0;
        rec.window = localized && !hold;
        rec.all = hold || (!stepping && ((found.suspect && !confirm) || (confirm && !localized) ||
            lone || erase_next_nxt || (has_weak && !single) || unconfirmed));
        record_nxt[rec.ref_num[REC_W-1:0]] = rec;
        if (rec.ref_num == REF_W'(1)) header_agree_nxt = err == last_err_nxt;

        // A change that no single weak symbol explains may come from a slip in the interval
        // before, hidden by an error on its reference, so that interval is erased as well.
        // A localized change that the next reference contradicts may have been two reference
        // errors, so its interval is erased after all.
        if ((confirm && !localized && !hold) || unconfirmed) begin
          record_nxt[rec.ref_num[REC_W-1:0]-1'b1].all = 1'b1;
          bypass_prev_nxt[g] = 1'b1;
          bypass_slot_nxt[g] = rec.ref_num[REC_W-1:0] - 1'b1;
        end

        // Doubt and a move erase every interval after the trusted reference that is still
        // held. Records of intervals that have already left are rewritten harmlessly.
        // A realignment erases only a range of fewer than half the references.
        room = trust_reach[g] - REF_W'(back);
        erase_room = trust_moved ? trust_back > back : room != '0 && !room[REF_W-1];
        if (realign) begin
          bypass_range_nxt[g] = erase_room;
          bypass_trust_nxt[g] = trust_nxt;
          bypass_top_nxt[g]   = bound;
          for (int r = 0; r < RECORDS; r++) begin
            behind = trust_moved ? distance[g][r] < REF_W'(trust_back) : within_trust[g][r];
            if (erase_room && behind && distance[g][r] >= REF_W'(back)) begin
              record_nxt[r].all = 1'b1;
            end else if (distance[g][r] < REF_W'(back)) begin
              record_nxt[r] = '{
                  ref_num: record_nxt[r].ref_num,
                  old_rot: found.err_move,
                  new_rot: found.err_move,
                  split: (OFF_W + 1)'(PILOT_PERIOD),
                  window: 1'b0,
                  all: 1'b0
              };
            end
          end
        end else if (trigger || found.move) begin
          for (int r = 0; r < RECORDS; r++) begin
            behind = trust_moved ? distance[g][r] < REF_W'(trust_back) : within_trust[g][r];
            if (behind) record_nxt[r].all = 1'b1;
          end
          bypass_range_nxt[g] = 1'b1;
          bypass_trust_nxt[g] = trust_nxt;
          bypass_top_nxt[g]   = rec.ref_num;
        end
        if (!hold && !stepping && on_home && probation_nxt == '0) begin
          trust_nxt   = rec.ref_num - REF_W'(TRUST_RUN - 1);
          trust_moved = 1'b1;
          trust_back  = BACK_W'(TRUST_RUN - 1);
        end
        if (!hold && !stepping && probation_nxt != '0) probation_nxt = probation_nxt - 1'b1;
        if (settled && (doubt_nxt || trigger)) probation_nxt = 4'(PROBATION);
        if (found.move) doubt_nxt = 1'b0;
        else if (trigger) doubt_nxt = 1'b1;
        if (settled) doubt_nxt = 1'b0;

        erased_nxt = erased_nxt + 2'(rec.all || realign);
        erase_was_nxt = erase_next_nxt;
        home_nxt = {home_nxt[BOUND_REFS-2:0], found.err};
        marked_nxt = {marked_nxt[BOUND_REFS-2:0], done_nxt.mark};
        if (realign) begin
          slip_nxt = slip_nxt + 2'(found.err_move != accepted_nxt);
          accepted_nxt = found.err_move;
          trust_nxt = bound;
          trust_moved = 1'b1;
          trust_back = back;
          realign_nxt = 1'b1;
          hold_nxt = 1'b0;
          doubt_nxt = 1'b0;
          erase_next_nxt = 1'b0;
          erase_was_nxt = 1'b0;
          tentative_nxt = 1'b0;
          realign_out_nxt = 1'b1;
          realign_from_nxt = {bound + 1'b1, OFF_W'(0)};
          err = found.err_move;
        end else if (hold) begin
          slip_nxt = slip_nxt + 2'(settled && last_err_nxt != accepted_nxt);
          if (settled) accepted_nxt = last_err_nxt;
          hold_nxt = !settled;
          erase_next_nxt = 1'b0;
          tentative_nxt = 1'b0;
          realign_nxt = 1'b0;
        end else begin
          slip_nxt = slip_nxt + 2'(confirm);
          if (confirm) accepted_nxt = last_err_nxt;
          erase_next_nxt = lone || (confirm && !localized) || unconfirmed;
          tentative_nxt  = localized;
          if (!found.skipped) realign_nxt = 1'b0;
        end
        if (found.move) begin
          realigned_nxt = realign;
          taken_nxt = 1'b0;
        end
        weak_before_nxt = has_weak;
        last_err_nxt = err;
        done_nxt = whole;
        open_nxt = LOC_EMPTY;
      end else if (found.present) begin
        open_nxt = whole;
      end

      // the next segment's reference is one further on
      if (trust_moved) trust_back = trust_back + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      last_err_r <= '0;
      erase_next_r <= 1'b0;
      erase_was_r <= 1'b0;
      weak_before_r <= 1'b0;
      tentative_r <= 1'b0;
      hold_r <= 1'b0;
      doubt_r <= 1'b0;
      trust_r <= '0;
      probation_r <= '0;
      realign_r <= 1'b0;
      realigned_r <= 1'b0;
      taken_r <= 1'b0;
      home_r <= '0;
      marked_r <= '0;
      open_r <= LOC_EMPTY;
      done_r <= LOC_EMPTY;
      for (int r = 0; r < RECORDS; r++) begin
        record_r[r] <= '{
            ref_num: '0,
            old_rot: '0,
            new_rot: '0,
            split: '0,
            window: 1'b0,
            all: 1'b1
        };
      end
      o_slip <= '0;
      o_erased <= '0;
      o_header_agree <= 1'b0;
      o_realign <= 1'b0;
      o_realign_from <= '0;
      bypass_prev_r <= '0;
      bypass_range_r <= '0;
    end else begin
      taken_r <= i_step ? taken_nxt : (taken_r || i_taken);
      if (i_step) begin
        accepted_r <= accepted_nxt;
        last_err_r <= last_err_nxt;
        erase_next_r <= erase_next_nxt;
        erase_was_r <= erase_was_nxt;
        weak_before_r <= weak_before_nxt;
        tentative_r <= tentative_nxt;
        hold_r <= hold_nxt;
        doubt_r <= doubt_nxt;
        trust_r <= trust_nxt;
        probation_r <= probation_nxt;
        realign_r <= realign_nxt;
        realigned_r <= realigned_nxt;
        home_r <= home_nxt;
        marked_r <= marked_nxt;
        open_r <= open_nxt;
        done_r <= done_nxt;
        record_r <= record_nxt;
        o_header_agree <= header_agree_nxt;
        o_realign_from <= realign_from_nxt;
        bypass_prev_r <= bypass_prev_nxt;
        bypass_range_r <= bypass_range_nxt;
      end
      o_slip <= i_step ? slip_nxt : 2'd0;
      o_erased <= i_step ? erased_nxt : 2'd0;
      o_realign <= i_step && realign_out_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      bypass_slot_r  <= bypass_slot_nxt;
      bypass_trust_r <= bypass_trust_nxt;
      bypass_top_r   <= bypass_top_nxt;
    end
  end

  assign o_rotation = accepted_r;

  // RECORD LOOKUP
  // The records of an output beat are read in the step before it leaves, and the lane
  // results are registered, to keep the record select off the output path. A decision in
  // the step of the read can still erase records of that beat, so those erasures are
  // registered beside the results and added at the output. The one other record write,
  // the decision of an interval, comes at least a step before its first symbol is read,
  // and the hazard check of pdsp_frame fails on a record written later.
  record_t [SEGS-1:0] out_rec;
  logic [SEGS-1:0][REF_W-1:0] out_ref;
  logic [SEGS-1:0][OFF_W+1:0] out_high;
  logic [LANES-1:0][1:0] rot_nxt, rot_r;
  logic [LANES-1:0] erase_nxt, erase_r;
  logic [LANES-1:0] current_nxt, current_r;
  logic [OFF_W-1:0] out_off_r;  // offset of lane 0 in its interval
  logic [SEGS-1:0][REC_W-1:0] out_slot_r;  // record slot of each segment
  logic [SEGS-1:0][REF_W-1:0] out_held_r;  // interval held in that slot

  always_comb begin
    for (int g = 0; g < SEGS; g++) begin
      out_ref[g]  = i_out_index[SF_W-1:OFF_W] + REF_W'(g);
      out_rec[g]  = record_r[out_ref[g][REC_W-1:0]];
      out_high[g] = {1'b0, out_rec[g].split} + (OFF_W + 2)'(i_erase_half);
    end

    for (int i = 0; i < LANES; i++) begin
      logic [POS_W-1:0] pos;
      int seg;
      record_t rec;
      logic [OFF_W:0] off;
      logic [OFF_W+1:0] low;
      pos = POS_W'(i_out_index[OFF_W-1:0]) + POS_W'(i);
      seg = int'(pos[POS_W-1:OFF_W]);
      rec = out_rec[seg];
      off = {1'b0, pos[OFF_W-1:0]};
      low = {1'b0, off} + (OFF_W + 2)'(i_erase_half);
      rot_nxt[i] = (off < rec.split) ? rec.old_rot : rec.new_rot;
      erase_nxt[i] = rec.all ||
          (rec.window && low >= {1'b0, rec.split} && {1'b0, off} < out_high[seg]);
      current_nxt[i] = rec.ref_num == out_ref[seg];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rot_r <= '0;
      erase_r <= '1;
      current_r <= '0;
    end else if (i_step) begin
      rot_r <= rot_nxt;
      erase_r <= erase_nxt;
      current_r <= current_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      out_off_r <= i_out_index[OFF_W-1:0];
      for (int g = 0; g < SEGS; g++) begin
        out_slot_r[g] <= out_ref[g][REC_W-1:0];
        out_held_r[g] <= out_rec[g].ref_num;
      end
    end
  end

  // Erasures written in the step of the read
  logic [SEGS-1:0] bypass;

  always_comb begin
    for (int g = 0; g < SEGS; g++) begin
      bypass[g] = 1'b0;
      for (int d = 0; d < SEGS; d++) begin
        logic [REF_W-1:0] above;
        logic [REF_W-1:0] span;
        above = out_held_r[g] - bypass_trust_r[d] - 1'b1;
        span  = bypass_top_r[d] - bypass_trust_r[d];
        if (bypass_prev_r[d] && out_slot_r[g] == bypass_slot_r[d]) bypass[g] = 1'b1;
        if (bypass_range_r[d] && above < span) bypass[g] = 1'b1;
      end
    end

    for (int i = 0; i < LANES; i++) begin
      o_rot[i] = rot_r[i];
      o_erase[i] = erase_r[i] || bypass[(int'(out_off_r)+i)>>OFF_W];
      o_current[i] = current_r[i];
    end
  end

  // ASSERTIONS
  a_move_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_move |-> pending_r);

endmodule
