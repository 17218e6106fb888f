// Superframe lock machine, pairing of header hits and the alignment they set.
module pdsp_frame_lock
  import pdsp_pkg::*;
#(
    parameter int LANES = 80
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic         [3:0]      i_miss_limit,
    input  logic                    i_restart,
    input  logic                    i_step,
    input  sf_index_t               i_pos,         // raw position of lane 0 of the hit beat
    input  logic         [1:0]      i_hit,         // per output, X then Y
    input  sf_index_t    [1:0]      i_hit_pos,
    input  logic         [1:0]      i_hit_pol,
    input  logic         [1:0]      i_move,        // per tx polarization, from its slip state
    input  frame_shift_t [1:0]      i_shift,
    input  logic         [1:0]      i_cdc_apply,   // per tx polarization, response move now
    input  frame_shift_t            i_cdc_shift,
    output logic         [1:0]      o_move_taken,  // i_move is taken in this clock
    output logic                    o_locked,
    output logic                    o_header_ok,
    output logic                    o_swapped,
    output frame_delay_t [1:0]      o_delay,       // per tx polarization
    output logic         [1:0][4:0] o_skew,
    output sf_index_t               o_index,       // aligned beat formed in this step
    output logic                    o_lock_found,
    output logic                    o_lock_lost,
    output logic                    o_pol_same
);

  localparam int SKEW_MAX = 8;
  localparam int MARGIN = 2 * FRAME_SHIFT_MAX;  // room for moves either way
  localparam int DELAY_MAX = FRAME_DELAY_MAX;
  localparam int DELAY_W = $bits(frame_delay_t);
  localparam int WARM = 4 + (HDR_LEN + LANES - 2) / LANES;  // steps before hits count
  localparam int WARM_W = $clog2(WARM + 1);
  localparam logic signed [SF_W-1:0] SKEW_LIMIT = SF_W'(SKEW_MAX);

  typedef enum logic [1:0] {
    HUNT,
    CONFIRM,
    LOCKED
  } state_e;

  typedef struct packed {
    logic valid;
    sf_index_t pos;
    logic pol;
  } kept_t;

  state_e state_r, state_nxt;
  kept_t [1:0] kept_r, kept_nxt;
  sf_index_t [1:0] expect_r, expect_nxt;
  logic pol_x_r, pol_x_nxt;  // tx polarization on output X
  logic late_y_r, late_y_nxt;  // output Y ends its header last
  logic [1:0] pass_r, pass_nxt;
  logic [3:0] miss_r, miss_nxt;
  logic header_ok_nxt;
  logic swapped_nxt;
  frame_delay_t [1:0] delay_nxt;
  logic [1:0][4:0] skew_nxt;
  sf_index_t index_nxt;
  logic [1:0] taken;
  logic found_nxt, lost_nxt, same_nxt;
  logic [WARM_W-1:0] warm_r;
  logic [1:0] hit;

  // Hits of the first beats after reset come from windows that reach back before it.
  assign hit = (int'(warm_r) >= WARM) ? i_hit : 2'b00;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) warm_r <= '0;
    else if (i_step && int'(warm_r) < WARM) warm_r <= warm_r + 1'b1;
  end

  // PAIRING AND CHECKS
  always_comb begin
    kept_t [1:0] fresh;
    logic signed [SF_W-1:0] diff;
    logic [1:0] here;
    logic [1:0] pass_now;
    logic judge;
    logic found;
    logic [3:0] limit;
    sf_index_t late;
    sf_index_t [1:0] own;
    sf_index_t [1:0] other;
    frame_delay_t [1:0] align_delay;
    logic [1:0][4:0] align_skew;
    logic pair;

    state_nxt = state_r;
    kept_nxt = kept_r;
    expect_nxt = expect_r;
    pol_x_nxt = pol_x_r;
    late_y_nxt = late_y_r;
    pass_nxt = pass_r;
    miss_nxt = miss_r;
    header_ok_nxt = o_header_ok;
    swapped_nxt = o_swapped;
    delay_nxt = o_delay;
    skew_nxt = o_skew;
    index_nxt = i_step ? o_index + sf_index_t'(LANES) : o_index;
    found_nxt = 1'b0;
    lost_nxt = 1'b0;
    same_nxt = 1'b0;
    taken = 2'b00;
    limit = (i_miss_limit == 4'd0) ? 4'd1 : i_miss_limit;

    for (int p = 0; p < 2; p++) begin
      fresh[p] = kept_r[p];
      if (kept_r[p].valid && (i_pos - kept_r[p].pos) > sf_index_t'(SKEW_MAX)) fresh[p].valid = 1'b0;
      if (hit[p]) fresh[p] = '{valid: 1'b1, pos: i_hit_pos[p], pol: i_hit_pol[p]};
    end
    diff = $signed(fresh[1].pos - fresh[0].pos);
    pair = fresh[0].valid && fresh[1].valid && (|hit);
    pair = pair && diff >= -SKEW_LIMIT && diff <= SKEW_LIMIT;
    late = (diff > 0) ? fresh[1].pos : fresh[0].pos;
    for (int k = 0; k < 2; k++) begin
      own[k] = (fresh[0].pol == k[0]) ? fresh[0].pos : fresh[1].pos;
      other[k] = (fresh[0].pol == k[0]) ? fresh[1].pos : fresh[0].pos;
      align_delay[k] = DELAY_W'(late - own[k]) + DELAY_W'(MARGIN);
      align_skew[k] = 5'(own[k] - other[k]);
    end

    for (int p = 0; p < 2; p++) begin
      here[p] = (expect_r[p] - i_pos) < sf_index_t'(LANES);
      pass_now[p] = hit[p] && (i_hit_pos[p] == expect_r[p]) && (i_hit_pol[p] == (pol_x_r ^ p[0]));
      if (here[p]) pass_nxt[p] = pass_now[p];
    end
    judge = here[late_y_r];
    found = pass_nxt[0] && pass_nxt[1];

    if (i_step) begin
      unique case (state_r)
        HUNT: begin
          kept_nxt = fresh;
          if (pair) begin
            kept_nxt = '0;
            if (fresh[0].pol == fresh[1].pol) begin
              same_nxt = 1'b1;
            end else begin
              state_nxt = CONFIRM;
              expect_nxt[0] = fresh[0].pos;
              expect_nxt[1] = fresh[1].pos;
              pol_x_nxt = fresh[0].pol;
              late_y_nxt = diff > 0;
              pass_nxt = '0;
              swapped_nxt = fresh[0].pol;
              delay_nxt = align_delay;
              skew_nxt = align_skew;
              index_nxt = i_pos + sf_index_t'(4 * LANES - MARGIN + HDR_LEN - 1) - late;
            end
          end
        end
        CONFIRM: begin
          if (judge) begin
            header_ok_nxt = found;
            if (found) begin
              state_nxt = LOCKED;
              miss_nxt  = '0;
              found_nxt = 1'b1;
            end else begin
              state_nxt = HUNT;
              kept_nxt = '0;
              header_ok_nxt = 1'b0;
            end
          end
        end
        LOCKED: begin
          if (judge) begin
            header_ok_nxt = found;
            if (found) begin
              miss_nxt = '0;
            end else if (miss_r + 4'd1 >= limit) begin
              state_nxt = HUNT;
              kept_nxt = '0;
              header_ok_nxt = 1'b0;
              lost_nxt = 1'b1;
            end else begin
              miss_nxt = miss_r + 4'd1;
            end
          end
        end
        default: state_nxt = HUNT;
      endcase
    end

    // MOVES
    // A response move of cdc is exact and comes first. A search move shifts one
    // polarization's expected header end with its delay, so the aligned index runs on
    // unchanged. A move that leaves the delay range is not taken.
    for (int k = 0; k < 2; k++) begin
      logic p;
      p = k[0] ^ pol_x_r;
      if (i_cdc_apply[k]) begin
        delay_nxt[k] = DELAY_W'($signed({2'b00, delay_nxt[k]}) - (DELAY_W + 2)'(i_cdc_shift));
        if (state_r != HUNT) expect_nxt[p] = expect_nxt[p] + sf_index_t'(i_cdc_shift);
      end
    end
    if (state_r != HUNT && |i_cdc_apply) late_y_nxt = $signed(expect_nxt[1] - expect_nxt[0]) > 0;

    // A locked machine holds its delays through the pairing, so whether a move is taken is
    // worked out from the registered delays and not from the pairing of this step's hits.
    for (int k = 0; k < 2; k++) begin
      logic p;
      logic signed [DELAY_W+1:0] held;
      logic signed [DELAY_W+1:0] moved;
      p = k[0] ^ pol_x_r;
      held = $signed({2'b00, o_delay[k]});
      if (i_cdc_apply[k]) held = $signed({2'b00, DELAY_W'(held - (DELAY_W + 2)'(i_cdc_shift))});
      moved = held - (DELAY_W + 2)'(i_shift[k]);
      if (state_r == LOCKED && i_move[k] && int'(moved) >= 0 && int'(moved) <= DELAY_MAX) begin
        taken[k] = 1'b1;
        delay_nxt[k] = DELAY_W'(moved);
        expect_nxt[p] = expect_nxt[p] + sf_index_t'(i_shift[k]);
      end
    end
    if (state_r == LOCKED && |i_move) late_y_nxt = $signed(expect_nxt[1] - expect_nxt[0]) > 0;

    if (i_restart) begin
      state_nxt = HUNT;
      kept_nxt = '0;
      header_ok_nxt = 1'b0;
      miss_nxt = '0;
      lost_nxt = state_r == LOCKED;
      found_nxt = 1'b0;
    end
  end

  // STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= HUNT;
      kept_r <= '0;
      expect_r <= '0;
      pol_x_r <= 1'b0;
      late_y_r <= 1'b0;
      pass_r <= '0;
      miss_r <= '0;
      o_header_ok <= 1'b0;
      o_swapped <= 1'b0;
      o_delay <= '0;
      o_skew <= '0;
      o_index <= '0;
      o_lock_found <= 1'b0;
      o_lock_lost <= 1'b0;
      o_pol_same <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      kept_r   <= kept_nxt;
      expect_r <= expect_nxt;
      pol_x_r  <= pol_x_nxt;
      late_y_r <= late_y_nxt;
      if (i_step) pass_r <= pass_nxt;
      miss_r <= miss_nxt;
      o_header_ok <= header_ok_nxt;
      o_swapped <= swapped_nxt;
      o_delay <= delay_nxt;
      o_skew <= skew_nxt;
      o_index <= index_nxt;
      o_lock_found <= found_nxt;
      o_lock_lost <= lost_nxt;
      o_pol_same <= same_nxt;
    end
  end

  assign o_locked = state_r == LOCKED;
  assign o_move_taken = taken;

  // ASSERTIONS
  if (DELAY_MAX >= (1 << DELAY_W)) begin : g_delay_check
    $error("frame_delay_t cannot hold FRAME_DELAY_MAX");
  end

`ifndef SYNTHESIS
  a_delay_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(o_delay[0]) <= DELAY_MAX && int'(o_delay[1]) <= DELAY_MAX);
  a_shift_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_move[0] |-> i_shift[0] != '0);
  a_shift_y :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_move[1] |-> i_shift[1] != '0);
`endif

endmodule
