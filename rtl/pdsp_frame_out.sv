// Delay line addressing, step reach, realignment and output stage of frame.
module pdsp_frame_out
  import pdsp_pkg::*;
#(
    parameter  int LANES   = 80,
    localparam int SHIFT   = (LANES < FRAME_SHIFT_MAX) ? LANES : FRAME_SHIFT_MAX,
    localparam int DELAY   = frame_delay(LANES),
    localparam int DELAY_W = $clog2(DELAY)
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_valid,
    input  logic                                       i_locked,
    input  logic                                       i_header_ok,
    input  logic         [        1:0]                 i_header_agree,
    input  logic         [        1:0][LANES-1:0]      i_mark,           // aligned beat flagged
    input  sf_index_t                                  i_aligned_index,
    input  sf_index_t    [        1:0]                 i_switch_index,
    input  frame_shift_t [        1:0]                 i_switch_shift,
    input  logic         [        1:0]                 i_realign,
    input  sf_index_t    [        1:0]                 i_realign_from,
    input  logic         [        1:0][LANES-1:0][1:0] i_rot,
    input  logic         [        1:0][LANES-1:0]      i_erase,
    input  logic         [        1:0][LANES-1:0]      i_current,
    input  sf_index_t                                  i_line_index,     // of the line read
    input  frame_held_t  [        1:0][LANES-1:0]      i_line_sym,
    input  frame_held_t  [        1:0][SHIFT-1:0]      i_line_head,
    output logic         [DELAY_W-1:0]                 o_wr_addr,
    output logic         [DELAY_W-1:0]                 o_rd_addr,
    output sf_index_t                                  o_out_next,       // next output beat
    output logic         [        1:0]                 o_realign_room,
    output logic                                       o_reach_count,    // a rising step mark
    output logic                                       o_valid,
    output sf_index_t                                  o_index,
    output frame_sym_t   [  LANES-1:0]                 o_x,
    output frame_sym_t   [  LANES-1:0]                 o_y
);

  localparam int REACH = DELAY - 3;  // beats a rising step mark erases ahead of itself
  localparam int MOVE_ERASE = 5;  // symbols erased either side of a response move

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

  sf_index_t out_index;  // s of lane 0 at the output stage
  sf_index_t out_next;  // s of lane 0 in the next output beat

  // DELAY LINE
  logic [DELAY_W-1:0] wr_addr_r;
  logic [DELAY_W:0] fill_r;

  assign o_wr_addr = wr_addr_r;
  assign o_rd_addr = (int'(wr_addr_r) + 3 >= DELAY) ? DELAY_W'(int'(wr_addr_r) + 3 - DELAY) :
      DELAY_W'(int'(wr_addr_r) + 3);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
      fill_r <= '0;
    end else if (i_valid) begin
      wr_addr_r <= (int'(wr_addr_r) == DELAY - 1) ? '0 : wr_addr_r + 1'b1;
      if (int'(fill_r) < DELAY) fill_r <= fill_r + 1'b1;
    end
  end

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

  always_comb begin
    mark_rise  = |i_mark && !mark_before_r;
    reach_left = reach_from_r + sf_index_t'(REACH * LANES) - out_index;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reach_count_r <= 1'b0;
    else reach_count_r <= i_valid && mark_rise;
  end

  assign o_reach_count = reach_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_before_r <= 1'b0;
      reach_on_r <= 1'b0;
      reach_from_r <= '0;
    end else if (i_valid) begin
      mark_before_r <= |i_mark;
      if (mark_rise) begin
        reach_on_r   <= 1'b1;
        reach_from_r <= i_aligned_index - sf_index_t'(REACH * LANES);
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
  frame_held_t [1:0][SHIFT-1:0] out_tail_r;  // last symbols of the beat that left before
  frame_held_t [1:0][LANES-1:0] line_sym;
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
      frame_held_t [SHIFT+LANES+SHIFT-1:0] reach;
      int lane_shift[LANES];
      for (int j = 0; j < SHIFT; j++) reach[j] = out_tail_r[k][j];
      for (int i = 0; i < LANES; i++) reach[SHIFT+i] = i_line_sym[k][i];
      for (int j = 0; j < SHIFT; j++) reach[SHIFT+LANES+j] = i_line_head[k][j];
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
      o_realign_room[k] = !range_r[k][0].on || !range_r[k][1].on;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int k = 0; k < 2; k++) out_tail_r[k] <= i_line_sym[k][LANES-1-:SHIFT];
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
          if (!i_locked || (i_valid && left <= 0)) range_r[k][r].on <= 1'b0;
        end
        if (i_realign[k]) begin
          int r;
          r = range_r[k][0].on ? 1 : 0;
          range_r[k][r] <= '{
              on: 1'b1,
              from : i_realign_from[k],
              to: i_switch_index[k],
              shift: i_switch_shift[k]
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
  assign out_next = (primed && deliver_nxt) ? out_index + sf_index_t'(LANES) : i_line_index;
  assign o_out_next = out_next;

  always_comb begin
    deliver_nxt = deliver_r;
    missed_nxt  = missed_r;
    for (int i = 0; i < LANES; i++) begin
      sf_index_t s;
      s = out_index + sf_index_t'(i);
      if (s == '0) begin
        deliver_nxt = i_locked;
        missed_nxt  = !i_header_ok && i_header_agree != 2'b11;
      end
      keep_nxt[i] = primed && deliver_nxt;
      hazard[i]   = 1'b0;
      for (int k = 0; k < 2; k++) begin
        logic erase;
        llr_t llr0;
        llr_t llr1;
        erase = i_erase[k][i] || reach_erase[i] || line_sym[k][i].cut || missed_nxt ||
            !i_locked || realign_erase[k][i];
        llr0 = line_sym[k][i].llr0;
        llr1 = line_sym[k][i].llr1;
        unique case (i_rot[k][i])
          2'd0: out_nxt[k][i] = '{llr0: llr0, llr1: llr1, erase: 1'b0, keep: 1'b1};
          2'd1: out_nxt[k][i] = '{llr0: llr1, llr1: negate(llr0), erase: 1'b0, keep: 1'b1};
          2'd2:
          out_nxt[k][i] = '{llr0: negate(llr0), llr1: negate(llr1), erase: 1'b0, keep: 1'b1};
          default: out_nxt[k][i] = '{llr0: negate(llr1), llr1: llr0, erase: 1'b0, keep: 1'b1};
        endcase
        if (!keep_nxt[i]) out_nxt[k][i] = '0;
        else if (erase) out_nxt[k][i] = '{llr0: '0, llr1: '0, erase: 1'b1, keep: 1'b1};
        if (keep_nxt[i] && !erase && !i_current[k][i]) hazard[i] = 1'b1;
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
        out_index_r <= i_line_index;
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
      i_locked && reach_on_r |-> int'(reach_left) < (REACH + 1) * LANES || reach_left[SF_W-1]);
  a_realign_order_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_realign[0] |-> $signed(
      i_switch_index[0] - i_realign_from[0]
  ) > 0);
  a_realign_order_y :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_realign[1] |-> $signed(
      i_switch_index[1] - i_realign_from[1]
  ) > 0);
  a_no_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> hazard == '0);

  // o_valid is i_valid one clock later, and low in the first clock out of reset
  a_valid_follows :
  assert property (@(posedge i_clk) $past(i_rst_n) && i_rst_n |-> o_valid == $past(i_valid));
  a_valid_after_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> !o_valid);
`endif

endmodule
