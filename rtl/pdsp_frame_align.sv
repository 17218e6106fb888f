// Input beats, polarization alignment and response moves of frame.
module pdsp_frame_align
  import pdsp_pkg::*;
#(
    parameter  int LANES   = 80,
    localparam int SHIFT   = (LANES < FRAME_SHIFT_MAX) ? LANES : FRAME_SHIFT_MAX,
    localparam int DELAY_W = $clog2(frame_delay(LANES))
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input beat_side_t i_side,
    input soft_sym_t [LANES-1:0] i_x,
    input soft_sym_t [LANES-1:0] i_y,
    input logic i_swapped,
    input frame_delay_t [1:0] i_delay,  // per tx polarization
    input logic [1:0] i_move,  // from the slip state
    input logic [1:0] i_move_taken,
    input frame_shift_t [1:0] i_move_shift,
    input sf_index_t i_index,  // aligned beat formed now
    input logic [DELAY_W-1:0] i_line_addr,
    output logic [1:0][LANES-1:0][1:0] o_raw_dec,  // per output
    output sf_index_t o_raw_pos,  // raw position of lane 0
    output logic [1:0] o_cdc_apply,
    output frame_shift_t o_cdc_shift,
    output logic o_cdc_restart,
    output soft_sym_t [1:0][LANES-1:0] o_sym,  // aligned beat
    output logic [1:0][LANES-1:0] o_mark,  // its input beat was flagged
    output logic [1:0][LANES-1:0] o_moved,  // from the switch of a move
    output sf_index_t o_index,
    output sf_index_t [1:0] o_switch_index,
    output frame_shift_t [1:0] o_switch_shift,
    output logic o_line_write,  // into the delay line
    output logic [DELAY_W-1:0] o_line_addr,
    output sf_index_t o_line_index,
    output frame_held_t [1:0][LANES-1:0] o_line_sym,
    output frame_held_t [1:0][SHIFT-1:0] o_line_head
);

  localparam int MOVE_ERASE = 5;  // symbols erased either side of a response move
  localparam int AT_W = $clog2(LANES + FRAME_DELAY_MAX + 1) + 2;  // signed lane offsets
  localparam int OFF_W = $clog2(PILOT_PERIOD);

  typedef struct packed {
    soft_sym_t sym;
    logic mark;  // its input beat was flagged
  } marked_t;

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

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < LANES; i++) o_raw_dec[p][i] = raw_r[p][i].dec;
    end
  end

  assign o_raw_pos = raw_pos_r;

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
      moved = int'(i_delay[k]) - int'(raw_move_r.symbols);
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
        at = int'(raw_move_r.lane) + int'(i_delay[k]);
        if (raw_move_r.symbols > 0) at = at - int'(raw_move_r.symbols);
        cdc_at[k] = AT_W'(at);
      end
      at = int'(cdc_at[k]);
      n = int'(cdc_n[k]);
      size = (n < 0) ? -n : n;
      moved = int'(i_delay[k]) - n;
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
    o_cdc_apply = i_valid ? cdc_switch : 2'b00;
    o_cdc_shift = cdc_switch[0] ? cdc_n[0] : cdc_n[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cdc_active_r <= '0;
      cdc_at_r <= '0;
      cdc_n_r <= '0;
      cdc_bad_r <= 1'b0;
      o_cdc_restart <= 1'b0;
    end else begin
      o_cdc_restart <= i_valid && |cdc_fail && (!cdc_bad || !(|cdc_ahead));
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
      offset = int'(i_index[OFF_W-1:0]);
      switch_lane[k] = 0;
      if (move_wait_r[k] && move_took_r[k] && i_move_shift[k] > 0 && offset < int'(i_move_shift[k]))
        switch_lane[k] = int'(i_move_shift[k]) - offset;
      for (int i = 0; i < LANES; i++) moved_nxt[k][i] = move_wait_r[k] && i >= switch_lane[k];
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      marked_t [FRAME_DELAY_MAX+LANES-1:0] line;
      int source;
      source = i_swapped ? 1 - k : k;
      for (int i = 0; i < FRAME_DELAY_MAX; i++) line[i] = tail_r[source][i];
      for (int i = 0; i < LANES; i++)
      line[FRAME_DELAY_MAX+i] = '{sym: raw_r[source][i], mark: raw_step_r};
      for (int i = 0; i < LANES; i++) begin
        int lane_delay;
        lane_delay = int'(i_delay[k]);
        if (cdc_switch[k] && i >= int'(cdc_at[k])) lane_delay = lane_delay - int'(cdc_n[k]);
        if (i < switch_lane[k]) lane_delay = lane_delay + int'(i_move_shift[k]);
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
      aligned_index_r <= i_index;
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
        if (i_move[k]) begin
          move_wait_r[k] <= 1'b1;
          move_took_r[k] <= i_move_taken[k];
        end else if (i_valid) begin
          move_wait_r[k] <= 1'b0;
        end
        if (i_valid && move_wait_r[k] && move_took_r[k]) begin
          switch_index_r[k] <= i_index + sf_index_t'(switch_lane[k]);
          switch_shift_r[k] <= i_move_shift[k];
        end
      end
      if (i_valid) aligned_moved_r <= moved_nxt;
    end
  end

  // ALIGNED BEAT
  frame_held_t [1:0][LANES-1:0] line_sym_nxt;
  frame_held_t [1:0][SHIFT-1:0] line_head_nxt;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < LANES; i++) begin
        o_sym[k][i] = aligned_r[k][i].sym;
        o_mark[k][i] = aligned_r[k][i].mark;
        line_sym_nxt[k][i] = '{
            llr0: aligned_r[k][i].sym.llr0,
            llr1: aligned_r[k][i].sym.llr1,
            cut: cut_r[k][i] || (i_valid && cut_before[k][i])
        };
      end
      // The window of a response move reaches back at most five lanes into a beat, so
      // these leading symbols have their final window bits already.
      for (int j = 0; j < SHIFT; j++) begin
        line_head_nxt[k][j] = '{
            llr0: aligned_nxt[k][j].sym.llr0,
            llr1: aligned_nxt[k][j].sym.llr1,
            cut: cut_nxt[k][j]
        };
      end
    end
  end

  // The line is written into the delay line a clock late, to keep the alignment select
  // off the RAM inputs. Its address is read DELAY - 3 steps after the write, and the line
  // it overwrites has left three steps before, so the late write is never seen.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_line_write <= 1'b0;
    else o_line_write <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      o_line_addr  <= i_line_addr;
      o_line_index <= i_index;
      o_line_sym   <= line_sym_nxt;
      o_line_head  <= line_head_nxt;
    end
  end

  assign o_moved = aligned_moved_r;
  assign o_index = aligned_index_r;
  assign o_switch_index = switch_index_r;
  assign o_switch_shift = switch_shift_r;

  // ASSERTIONS
  // Yosys reads no implication, so the checks are left to simulation.
`ifndef SYNTHESIS
  a_move_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && raw_move_r.valid |-> !(cdc_active_r[0] && cdc_at_r[0] >= 0) &&
      !(cdc_active_r[1] && cdc_at_r[1] >= 0));
  a_switch_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> !(move_wait_r[0] && cdc_switch[0]) && !(move_wait_r[1] && cdc_switch[1]));
`endif

endmodule
