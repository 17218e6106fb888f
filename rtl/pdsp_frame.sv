// Superframe lock, polarization alignment, slip correction and erasure marking.
module pdsp_frame
  import pdsp_pkg::*;
#(
    parameter int LANES = 80
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  frame_cfg_t                i_cfg,
    input  logic                      i_restart,
    input  logic                      i_valid,
    input  beat_side_t                i_side,
    input  soft_sym_t     [LANES-1:0] i_x,
    input  soft_sym_t     [LANES-1:0] i_y,
    output logic                      o_valid,
    output sf_index_t                 o_index,
    output frame_sym_t    [LANES-1:0] o_x,
    output frame_sym_t    [LANES-1:0] o_y,
    output frame_status_t             o_status
);

  // The delay also sets the reach of a rising step mark, which must cover the 47 beats that
  // foe takes to flag a step it follows, so it never falls below REACH_DELAY.
  localparam int REACH_DELAY = 55;
  localparam int SLIP_DELAY = (LANES + HDR_LEN + PILOT_PERIOD - 2) / LANES + 6;
  localparam int DELAY = SLIP_DELAY > REACH_DELAY ? SLIP_DELAY : REACH_DELAY;  // alignment to output
  localparam int DELAY_W = $clog2(DELAY);
  localparam int REACH = DELAY - 3;  // beats a rising step mark erases ahead of itself
  localparam int RECORDS = 1 << $clog2(LANES * DELAY / PILOT_PERIOD + 3);
  localparam int HOLD_W = 2 * LLR_W + 1;
  localparam int MOVE_ERASE = 5;  // symbols erased either side of a response move
  localparam int AT_W = $clog2(LANES + FRAME_DELAY_MAX + 1) + 2;  // signed lane offsets
  localparam int OFF_W = $clog2(PILOT_PERIOD);
  // Symbols of the next beat kept with each line. A beat narrower than the search range
  // limits the moves, as in the slip decisions.
  localparam int SHIFT = (LANES < FRAME_SHIFT_MAX) ? LANES : FRAME_SHIFT_MAX;
  localparam int LINE_W = SF_W + 2 * (LANES + SHIFT) * HOLD_W;

  typedef struct packed {
    soft_sym_t sym;
    logic mark;  // its input beat was flagged
  } marked_t;

  typedef struct packed {
    llr_t llr0;
    llr_t llr1;
    logic cut;   // inside the window of a response move
  } held_t;

  typedef struct packed {
    sf_index_t next_index;  // index of the beat written after this one
    held_t [1:0][LANES-1:0] sym;
    held_t [1:0][SHIFT-1:0] head;  // first symbols of the next aligned beat
  } line_t;

  // Symbols from f to a - 1 of a realigned move leave from s + shift.
  typedef struct packed {
    logic on;
    sf_index_t from;  // f
    sf_index_t to;  // switch position a
    frame_shift_t shift;
  } range_t;

  function automatic llr_t negate(input llr_t value);
    return (value == llr_t'(-128)) ? llr_t'(127) : -value;
  endfunction

  // INPUT
  soft_sym_t [1:0][LANES-1:0] raw_r;
  logic raw_step_r;
  move_t raw_move_r;
  sf_index_t raw_pos_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      raw_r[0] <= i_x;
      raw_r[1] <= i_y;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_step_r <= 1'b0;
      raw_move_r <= '0;
    end else if (i_valid) begin
      raw_step_r <= i_side.step;
      raw_move_r <= i_side.move;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) raw_pos_r <= -sf_index_t'(LANES);
    else if (i_valid) raw_pos_r <= raw_pos_r + sf_index_t'(LANES);
  end

  // HEADER CORRELATION
  logic [1:0] hit;
  sf_index_t [1:0] hit_pos;
  logic [1:0] hit_pol;

  for (genvar p = 0; p < 2; p++) begin : g_corr
    logic [LANES-1:0][1:0] dec;

    for (genvar i = 0; i < LANES; i++) begin : g_dec
      assign dec[i] = raw_r[p][i].dec;
    end

    pdsp_frame_corr #(
        .LANES(LANES)
    ) u_corr (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_step  (i_valid),
        .i_dec   (dec),
        .i_pos   (raw_pos_r),
        .i_thresh(i_cfg.hdr_thresh),
        .o_hit   (hit[p]),
        .o_pos   (hit_pos[p]),
        .o_pol   (hit_pol[p])
    );
  end

  // LOCK
  logic locked;
  logic header_ok;
  logic swapped;
  frame_delay_t [1:0] delay;
  logic [1:0] move;
  logic [1:0] move_taken;
  frame_shift_t [1:0] move_shift;
  logic [1:0] cdc_apply;
  frame_shift_t cdc_shift;
  logic cdc_restart_r;
  logic [1:0][4:0] skew;
  sf_index_t align_index;
  logic lock_found, lock_lost, pol_same;

  pdsp_frame_lock #(
      .LANES(LANES)
  ) u_lock (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_miss_limit(i_cfg.miss_limit),
      .i_restart   (i_restart || cdc_restart_r),
      .i_step      (i_valid),
      .i_pos       (raw_pos_r - sf_index_t'(3 * LANES)),
      .i_hit       (hit),
      .i_hit_pos   (hit_pos),
      .i_hit_pol   (hit_pol),
      .i_move      (move),
      .i_shift     (move_shift),
      .i_cdc_apply (cdc_apply),
      .i_cdc_shift (cdc_shift),
      .o_move_taken(move_taken),
      .o_locked    (locked),
      .o_header_ok (header_ok),
      .o_swapped   (swapped),
      .o_delay     (delay),
      .o_skew      (skew),
      .o_index     (align_index),
      .o_lock_found(lock_found),
      .o_lock_lost (lock_lost),
      .o_pol_same  (pol_same)
  );

  // ALIGNMENT
  marked_t [1:0][FRAME_DELAY_MAX-1:0] tail_r;
  marked_t [1:0][LANES-1:0] aligned_nxt, aligned_r;
  sf_index_t aligned_index_r;
  logic [1:0] move_wait_r;  // a move was asked for, so mark the next aligned beat
  logic [1:0] move_took_r;  // and the lock machine took it
  logic [1:0][LANES-1:0] moved_nxt, aligned_moved_r;
  int switch_lane[2];  // first lane at the new delay in the switch beat
  sf_index_t [1:0] switch_index_r;
  frame_shift_t [1:0] switch_shift_r;

  // RESPONSE MOVES
  // A move of cdc switches each polarization's delay at its own aligned lane, possibly a
  // beat or two after the input beat that carries it, and erases a window around the
  // switch. The window can start in the aligned beat formed one step earlier, which is
  // still on its way into the delay line, so its bits are added there.
  typedef logic signed [AT_W-1:0] lane_at_t;

  logic [1:0] cdc_active_r;
  lane_at_t [1:0] cdc_at_r;  // switch lane relative to the beat being formed
  frame_shift_t [1:0] cdc_n_r;
  logic [1:0] cdc_switch;
  lane_at_t [1:0] cdc_at;
  frame_shift_t [1:0] cdc_n;
  logic [1:0] cdc_have;
  logic [1:0] cdc_fail;
  logic cdc_bad_r, cdc_bad;  // the move leaves the delay range on either polarization
  logic [1:0] cdc_ahead;  // the switch of this polarization is still to come
  logic [1:0][LANES-1:0] cut_nxt, cut_r, cut_before;

  always_comb begin
    cdc_bad = cdc_bad_r;
    for (int k = 0; k < 2; k++) begin
      int moved;
      moved = int'(delay[k]) - int'(raw_move_r.symbols);
      if (raw_move_r.valid) begin
        if (k == 0) cdc_bad = 1'b0;
        if (moved < 0 || moved > FRAME_DELAY_MAX) cdc_bad = 1'b1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      int at, n, size, moved;
      at = 0;
      cdc_have[k] = cdc_active_r[k];
      cdc_at[k] = cdc_at_r[k];
      cdc_n[k] = cdc_n_r[k];
      if (raw_move_r.valid) begin
        cdc_have[k] = 1'b1;
        cdc_n[k] = frame_shift_t'(raw_move_r.symbols);
        at = int'(raw_move_r.lane) + int'(delay[k]);
        if (raw_move_r.symbols > 0) at = at - int'(raw_move_r.symbols);
        cdc_at[k] = AT_W'(at);
      end
      at = int'(cdc_at[k]);
      n = int'(cdc_n[k]);
      size = (n < 0) ? -n : n;
      moved = int'(delay[k]) - n;
      cdc_switch[k] = cdc_have[k] && at >= 0 && at < LANES && moved >= 0 &&
          moved <= FRAME_DELAY_MAX && !cdc_bad;
      cdc_fail[k] = cdc_have[k] && at >= 0 && at < LANES && !cdc_switch[k];
      cdc_ahead[k] = cdc_have[k] && at >= LANES;
      for (int i = 0; i < LANES; i++) begin
        cut_nxt[k][i] = cdc_have[k] && !cdc_bad && i >= at - MOVE_ERASE && i < at + MOVE_ERASE + size;
        cut_before[k][i] = cdc_have[k] && !cdc_bad && i - LANES >= at - MOVE_ERASE &&
            i - LANES < at + MOVE_ERASE + size;
      end
    end
    cdc_apply = i_valid ? cdc_switch : 2'b00;
    cdc_shift = cdc_switch[0] ? cdc_n[0] : cdc_n[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cdc_active_r <= '0;
      cdc_at_r <= '0;
      cdc_n_r <= '0;
      cdc_bad_r <= 1'b0;
      cdc_restart_r <= 1'b0;
    end else begin
      cdc_restart_r <= i_valid && |cdc_fail && (!cdc_bad || !(|cdc_ahead));
      if (i_valid) begin
        cdc_bad_r <= cdc_bad;
        for (int k = 0; k < 2; k++) begin
          int size;
          size = (cdc_n[k] < 0) ? -int'(cdc_n[k]) : int'(cdc_n[k]);
          cdc_at_r[k] <= cdc_at[k] - AT_W'(LANES);
          cdc_n_r[k] <= cdc_n[k];
          cdc_active_r[k] <= cdc_have[k] && int'(cdc_at[k]) - LANES + MOVE_ERASE + size > 0;
        end
      end
    end
  end

  // The switch of a taken move of d > 0 waits for lane d of an interval, so that the d
  // symbols it drops never hold a reference.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      int offset;
      offset = int'(align_index[OFF_W-1:0]);
      switch_lane[k] = 0;
      if (move_wait_r[k] && move_took_r[k] && move_shift[k] > 0 && offset < int'(move_shift[k]))
        switch_lane[k] = int'(move_shift[k]) - offset;
      for (int i = 0; i < LANES; i++) moved_nxt[k][i] = move_wait_r[k] && i >= switch_lane[k];
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      marked_t [FRAME_DELAY_MAX+LANES-1:0] line;
      int source;
      source = swapped ? 1 - k : k;
      for (int i = 0; i < FRAME_DELAY_MAX; i++) line[i] = tail_r[source][i];
      for (int i = 0; i < LANES; i++)
      line[FRAME_DELAY_MAX+i] = '{sym: raw_r[source][i], mark: raw_step_r};
      for (int i = 0; i < LANES; i++) begin
        int lane_delay;
        lane_delay = int'(delay[k]);
        if (cdc_switch[k] && i >= int'(cdc_at[k])) lane_delay = lane_delay - int'(cdc_n[k]);
        if (i < switch_lane[k]) lane_delay = lane_delay + int'(move_shift[k]);
        aligned_nxt[k][i] = line[FRAME_DELAY_MAX+i-lane_delay];
      end
    end
  end

  // Marks are reset, unlike the symbols they ride with, because a rising mark counts an
  // erasure and stale marks from before reset would count one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < 2; p++) begin
        for (int i = 0; i < FRAME_DELAY_MAX; i++) tail_r[p][i].mark <= 1'b0;
        for (int i = 0; i < LANES; i++) aligned_r[p][i].mark <= 1'b0;
      end
    end else if (i_valid) begin
      for (int p = 0; p < 2; p++) begin
        marked_t [FRAME_DELAY_MAX+LANES-1:0] line;
        for (int i = 0; i < FRAME_DELAY_MAX; i++) line[i] = tail_r[p][i];
        for (int i = 0; i < LANES; i++)
        line[FRAME_DELAY_MAX+i] = '{sym: raw_r[p][i], mark: raw_step_r};
        for (int i = 0; i < FRAME_DELAY_MAX; i++) tail_r[p][i] <= line[LANES+i];
      end
      aligned_r <= aligned_nxt;
      cut_r <= cut_nxt;
      aligned_index_r <= align_index;
    end
  end

  // The lock machine takes a move in the clock after the request, so the first aligned beat
  // formed after that clock is the first one at the new delay.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_wait_r <= '0;
      move_took_r <= '0;
      aligned_moved_r <= '0;
      switch_index_r <= '0;
      switch_shift_r <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (move[k]) begin
          move_wait_r[k] <= 1'b1;
          move_took_r[k] <= move_taken[k];
        end else if (i_valid) begin
          move_wait_r[k] <= 1'b0;
        end
        if (i_valid && move_wait_r[k] && move_took_r[k]) begin
          switch_index_r[k] <= align_index + sf_index_t'(switch_lane[k]);
          switch_shift_r[k] <= move_shift[k];
        end
      end
      if (i_valid) aligned_moved_r <= moved_nxt;
    end
  end

  // SLIP DECISIONS
  line_t line_in, line_out;
  sf_index_t out_index;  // s of lane 0 at the output stage
  sf_index_t out_next;  // s of lane 0 in the next output beat
  logic [1:0][LANES-1:0][1:0] rot;
  logic [1:0][LANES-1:0] slip_erase;
  logic [1:0][LANES-1:0] current;
  logic [1:0][1:0] rotation;
  logic [1:0][1:0] slip, erased;
  logic [1:0] header_agree;
  logic [1:0] realign;
  sf_index_t [1:0] realign_from;
  logic [1:0] realign_room;

  for (genvar k = 0; k < 2; k++) begin : g_slip
    logic [LANES-1:0][1:0] dec;
    rel_t [LANES-1:0] rel;
    logic [LANES-1:0] jump;
    logic [LANES-1:0] mark;
    logic [LANES-1:0] move_mark;

    for (genvar i = 0; i < LANES; i++) begin : g_lane
      assign dec[i] = aligned_r[k][i].sym.dec;
      assign rel[i] = aligned_r[k][i].sym.rel;
      assign jump[i] = aligned_r[k][i].sym.jump;
      assign mark[i] = aligned_r[0][i].mark || aligned_r[1][i].mark;
      assign move_mark[i] = aligned_moved_r[k][i];
    end

    pdsp_frame_slip #(
        .LANES  (LANES),
        .SEED   ((k == 0) ? SEED_X : SEED_Y),
        .RECORDS(RECORDS)
    ) u_slip (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_rel_thresh  (i_cfg.rel_thresh),
        .i_loc_margin  (i_cfg.loc_margin),
        .i_erase_half  (i_cfg.erase_half),
        .i_step        (i_valid),
        .i_index       (aligned_index_r),
        .i_dec         (dec),
        .i_rel         (rel),
        .i_jump        (jump),
        .i_mark        (mark),
        .i_move_mark   (move_mark),
        .i_taken       (move_taken[k]),
        .i_realign_room(realign_room[k]),
        .i_out_index   (out_next),
        .o_rot         (rot[k]),
        .o_erase       (slip_erase[k]),
        .o_current     (current[k]),
        .o_rotation    (rotation[k]),
        .o_slip        (slip[k]),
        .o_erased      (erased[k]),
        .o_move        (move[k]),
        .o_shift       (move_shift[k]),
        .o_header_agree(header_agree[k]),
        .o_realign     (realign[k]),
        .o_realign_from(realign_from[k])
    );
  end

  // DELAY LINE
  logic [DELAY_W-1:0] wr_addr_r;
  logic [DELAY_W-1:0] rd_addr;
  logic [  DELAY_W:0] fill_r;

  always_comb begin
    line_in.next_index = align_index;
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < LANES; i++) begin
        line_in.sym[k][i] = '{
            llr0: aligned_r[k][i].sym.llr0,
            llr1: aligned_r[k][i].sym.llr1,
            cut: cut_r[k][i] || (i_valid && cut_before[k][i])
        };
      end
      // The window of a response move reaches back at most five lanes into a beat, so
      // these leading symbols have their final window bits already.
      for (int j = 0; j < SHIFT; j++) begin
        line_in.head[k][j] = '{
            llr0: aligned_nxt[k][j].sym.llr0,
            llr1: aligned_nxt[k][j].sym.llr1,
            cut: cut_nxt[k][j]
        };
      end
    end
    rd_addr = (int'(wr_addr_r) + 3 >= DELAY) ? DELAY_W'(int'(wr_addr_r) + 3 - DELAY) :
        DELAY_W'(int'(wr_addr_r) + 3);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
      fill_r <= '0;
    end else if (i_valid) begin
      wr_addr_r <= (int'(wr_addr_r) == DELAY - 1) ? '0 : wr_addr_r + 1'b1;
      if (int'(fill_r) < DELAY) fill_r <= fill_r + 1'b1;
    end
  end

  pdsp_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(DELAY)
  ) u_delay (
      .i_clk    (i_clk),
      .i_wr_en  (i_valid && i_rst_n),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(line_in),
      .i_rd_en  (i_valid && i_rst_n),
      .i_rd_addr(rd_addr),
      .o_rd_data(line_out)
  );

  // STEP REACH
  // The step flag of the carrier path can come a few beats after the first rotated beat,
  // so a rising mark erases the REACH beats before it as they leave. Its range starts at
  // the next beat to leave, so a new rising mark covers whatever is left of the one before.
  logic mark_before_r;
  logic mark_rise;
  logic reach_count_r;  // a rising mark counts one erasure on both polarizations
  logic reach_on_r;
  sf_index_t reach_from_r;
  sf_index_t reach_left;
  logic [LANES-1:0] reach_erase;
  logic [1:0][LANES-1:0] aligned_mark;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < LANES; i++) aligned_mark[k][i] = aligned_r[k][i].mark;
    end
    mark_rise  = |aligned_mark && !mark_before_r;
    reach_left = reach_from_r + sf_index_t'(REACH * LANES) - out_index;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reach_count_r <= 1'b0;
    else reach_count_r <= i_valid && mark_rise;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_before_r <= 1'b0;
      reach_on_r <= 1'b0;
      reach_from_r <= '0;
    end else if (i_valid) begin
      mark_before_r <= |aligned_mark;
      if (mark_rise) begin
        reach_on_r   <= 1'b1;
        reach_from_r <= aligned_index_r - sf_index_t'(REACH * LANES);
      end else if (reach_left[SF_W-1] || reach_left == '0 || int'(reach_left) > DELAY * LANES) begin
        reach_on_r <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      sf_index_t s;
      s = out_index + sf_index_t'(i) - reach_from_r;
      reach_erase[i] = reach_on_r && int'(s) < (REACH + 1) * LANES;
    end
  end

  // REALIGNMENT
  // Each range is cut into lanes once per beat by its distance from the output index, so
  // the lanes only compare small numbers.
  range_t [1:0][1:0] range_r;
  held_t [1:0][SHIFT-1:0] out_tail_r;  // last symbols of the beat that left before
  held_t [1:0][LANES-1:0] line_sym;
  logic [1:0][LANES-1:0] realign_erase;

  function automatic int lane_from(input sf_index_t at, input sf_index_t base);
    logic signed [SF_W-1:0] distance;
    distance = $signed(at - base);
    if (distance[SF_W-1]) return 0;
    if (int'(distance) > LANES) return LANES;
    return int'(distance);
  endfunction

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      held_t [SHIFT+LANES+SHIFT-1:0] reach;
      int lane_shift[LANES];
      for (int j = 0; j < SHIFT; j++) reach[j] = out_tail_r[k][j];
      for (int i = 0; i < LANES; i++) reach[SHIFT+i] = line_out.sym[k][i];
      for (int j = 0; j < SHIFT; j++) reach[SHIFT+LANES+j] = line_out.head[k][j];
      for (int i = 0; i < LANES; i++) begin
        lane_shift[i] = 0;
        realign_erase[k][i] = 1'b0;
      end
      for (int r = 0; r < 2; r++) begin
        int first, last, settle, drop, shift, size;
        shift  = int'(range_r[k][r].shift);
        size   = (shift < 0) ? -shift : shift;
        first  = lane_from(range_r[k][r].from, out_index);
        last   = lane_from(range_r[k][r].to, out_index);
        settle = lane_from(range_r[k][r].from + sf_index_t'(MOVE_ERASE + size), out_index);
        drop   = (shift > 0) ? lane_from(range_r[k][r].to - sf_index_t'(shift), out_index) : last;
        for (int i = 0; i < LANES; i++) begin
          if (range_r[k][r].on && i >= first && i < last) begin
            if (i < drop) lane_shift[i] = shift;
            if (i < settle || i >= drop) realign_erase[k][i] = 1'b1;
          end
        end
      end
      for (int i = 0; i < LANES; i++) begin
        line_sym[k][i] = reach[SHIFT+i];
        for (int o = -SHIFT; o <= SHIFT; o++) begin
          if (lane_shift[i] == o) line_sym[k][i] = reach[SHIFT+i+o];
        end
      end
      realign_room[k] = !range_r[k][0].on || !range_r[k][1].on;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int k = 0; k < 2; k++) out_tail_r[k] <= line_out.sym[k][LANES-1-:SHIFT];
    end
  end

  // A range is filled when its decision reports, which is after its switch was formed,
  // and freed once the beat holding a - 1 has left.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      range_r <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        for (int r = 0; r < 2; r++) begin
          logic signed [SF_W-1:0] left;
          left = $signed(range_r[k][r].to - out_index - sf_index_t'(LANES));
          if (!locked || (i_valid && left <= 0)) range_r[k][r].on <= 1'b0;
        end
        if (realign[k]) begin
          int r;
          r = range_r[k][0].on ? 1 : 0;
          range_r[k][r] <= '{
              on: 1'b1,
              from : realign_from[k],
              to: switch_index_r[k],
              shift: switch_shift_r[k]
          };
        end
      end
    end
  end

  // OUTPUT
  logic deliver_r, deliver_nxt;
  sf_index_t out_index_r;
  logic missed_r, missed_nxt;  // the superframe leaving lost its own header
  logic primed;
  frame_sym_t [1:0][LANES-1:0] out_nxt;
  logic [LANES-1:0] keep_nxt;
  logic [LANES-1:0] hazard;

  assign primed = int'(fill_r) >= DELAY;

  // A new alignment can arrive while the erased rest of a superframe is still leaving, so
  // the index counts on by itself until that superframe is complete. The next index is
  // formed a step ahead, because the slip records of a beat are read in the step before
  // it leaves.
  assign out_index = out_index_r;
  assign out_next = (primed && deliver_nxt) ? out_index + sf_index_t'(LANES) : line_out.next_index;

  always_comb begin
    deliver_nxt = deliver_r;
    missed_nxt  = missed_r;
    for (int i = 0; i < LANES; i++) begin
      sf_index_t s;
      s = out_index + sf_index_t'(i);
      if (s == '0) begin
        deliver_nxt = locked;
        missed_nxt  = !header_ok && header_agree != 2'b11;
      end
      keep_nxt[i] = primed && deliver_nxt;
      hazard[i]   = 1'b0;
      for (int k = 0; k < 2; k++) begin
        logic erase;
        llr_t llr0;
        llr_t llr1;
        erase = slip_erase[k][i] || reach_erase[i] || line_sym[k][i].cut || missed_nxt ||
            !locked || realign_erase[k][i];
        llr0 = line_sym[k][i].llr0;
        llr1 = line_sym[k][i].llr1;
        unique case (rot[k][i])
          2'd0: out_nxt[k][i] = '{llr0: llr0, llr1: llr1, erase: 1'b0, keep: 1'b1};
          2'd1: out_nxt[k][i] = '{llr0: llr1, llr1: negate(llr0), erase: 1'b0, keep: 1'b1};
          2'd2:
          out_nxt[k][i] = '{llr0: negate(llr0), llr1: negate(llr1), erase: 1'b0, keep: 1'b1};
          default: out_nxt[k][i] = '{llr0: negate(llr1), llr1: llr0, erase: 1'b0, keep: 1'b1};
        endcase
        if (!keep_nxt[i]) out_nxt[k][i] = '0;
        else if (erase) out_nxt[k][i] = '{llr0: '0, llr1: '0, erase: 1'b1, keep: 1'b1};
        if (keep_nxt[i] && !erase && !current[k][i]) hazard[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deliver_r <= 1'b0;
      out_index_r <= '0;
      missed_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      o_valid <= i_valid;
      if (i_valid && primed) begin
        deliver_r <= deliver_nxt;
        missed_r <= missed_nxt;
        out_index_r <= out_next;
      end else if (i_valid) begin
        out_index_r <= line_out.next_index;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_index <= '0;
      o_x <= '0;
      o_y <= '0;
    end else if (i_valid) begin
      o_index <= out_index;
      o_x <= out_nxt[0];
      o_y <= out_nxt[1];
    end
  end

  // STATUS
  always_comb begin
    o_status = '0;
    o_status.lock = locked;
    o_status.lock_found = lock_found;
    o_status.lock_lost = lock_lost;
    o_status.swapped = swapped;
    o_status.pol_same = pol_same;
    o_status.slip = slip;
    for (int k = 0; k < 2; k++) o_status.erased[k] = erased[k] + 2'(reach_count_r);
    o_status.rotation = rotation;
    o_status.skew = skew;
  end

  // ASSERTIONS
  // Yosys reads no implication, so the checks are left to simulation.
`ifndef SYNTHESIS
  logic [SF_W:0] kept_count_r;
  logic count_error_r;
  logic last_keep_r;
  sf_index_t last_index_r;
  logic seen_r;
  logic [LANES-1:0] keep_mismatch;
  logic [LANES-1:0] erased_nonzero;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      keep_mismatch[i] = o_x[i].keep != o_y[i].keep;
      erased_nonzero[i] = (o_x[i].erase && (o_x[i].llr0 != '0 || o_x[i].llr1 != '0)) ||
          (o_y[i].erase && (o_y[i].llr0 != '0 || o_y[i].llr1 != '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_count_r <= '0;
      count_error_r <= 1'b0;
      last_keep_r <= 1'b0;
      last_index_r <= '0;
      seen_r <= 1'b0;
    end else if (o_valid) begin
      logic [SF_W:0] count;
      logic keep;
      count = kept_count_r;
      keep  = last_keep_r;
      for (int i = 0; i < LANES; i++) begin
        if (o_index + sf_index_t'(i) == '0) begin
          if (keep && count != (SF_W + 1)'(SF_LEN)) count_error_r <= 1'b1;
          count = '0;
        end else if (o_x[i].keep != keep) begin
          count_error_r <= 1'b1;
        end
        if (o_x[i].keep) count = count + 1'b1;
        keep = o_x[i].keep;
      end
      kept_count_r <= count;
      last_keep_r <= keep;
      last_index_r <= o_index;
      seen_r <= 1'b1;
    end
  end

  a_superframe_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !count_error_r);
  a_index_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && seen_r && last_keep_r && o_x[0].keep |->
      o_index == last_index_r + sf_index_t'(LANES));
  a_keep_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> keep_mismatch == '0);
  a_erased_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> erased_nonzero == '0);
  a_reach_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      locked && reach_on_r |-> int'(reach_left) < (REACH + 1) * LANES || reach_left[SF_W-1]);
  a_move_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && raw_move_r.valid |-> !(cdc_active_r[0] && cdc_at_r[0] >= 0) &&
      !(cdc_active_r[1] && cdc_at_r[1] >= 0));
  a_realign_order_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) realign[0] |-> $signed(
      switch_index_r[0] - realign_from[0]
  ) > 0);
  a_realign_order_y :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) realign[1] |-> $signed(
      switch_index_r[1] - realign_from[1]
  ) > 0);
  a_switch_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> !(move_wait_r[0] && cdc_switch[0]) && !(move_wait_r[1] && cdc_switch[1]));
  a_no_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> hazard == '0);

  // o_valid is i_valid one clock later, and low in the first clock out of reset
  a_valid_follows :
  assert property (@(posedge i_clk) $past(i_rst_n) && i_rst_n |-> o_valid == $past(i_valid));
  a_valid_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_valid);
`endif

endmodule
