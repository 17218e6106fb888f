// Header correlator of one equalizer output against both transmit headers.
module pdsp_frame_corr
  import pdsp_pkg::*;
#(
    parameter int LANES = 80
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_step,
    input  logic      [LANES-1:0][1:0] i_dec,
    input  sf_index_t                  i_pos,     // raw position of lane 0
    input  logic      [      7:0]      i_thresh,
    output logic                       o_hit,
    output sf_index_t                  o_pos,     // raw position of the header end
    output logic                       o_pol      // 0 tx X, 1 tx Y
);

  localparam int HIST = HDR_LEN - 1;
  localparam int GROUP = 16;
  localparam int GROUPS = HDR_LEN / GROUP;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int TREE = 1 << LANE_W;
  localparam int PART_W = $clog2(GROUP) + 2;  // signed -16..16
  localparam int SCORE_W = $clog2(HDR_LEN) + 2;  // signed -128..128
  localparam logic [SCORE_W-1:0] SCORE_MIN = {1'b1, {(SCORE_W - 1) {1'b0}}};

  typedef logic [HDR_LEN-1:0][1:0] header_t;

  function automatic header_t header_quadrants(input logic [LFSR_W-1:0] seed);
    header_t quadrants;
    logic [LFSR_W-1:0] state;
    logic [1:0] bits;
    state = seed;
    for (int j = 0; j < HDR_LEN; j++) begin
      bits = lfsr_symbol(state);
      quadrants[j] = {bits[1], bits[1] ^ bits[0]};
      state = lfsr_advance(state);
    end
    return quadrants;
  endfunction

  localparam header_t HEADER_X = header_quadrants(SEED_X);
  localparam header_t HEADER_Y = header_quadrants(SEED_Y);

  typedef struct packed {
    logic signed [SCORE_W-1:0] score;
    logic pol;
    logic [LANE_W-1:0] lane;
  } cand_t;

  // HISTORY
  logic [HIST-1:0][1:0] hist_r;
  logic [HIST+LANES-1:0][1:0] window;

  assign window = {i_dec, hist_r};

  always_ff @(posedge i_clk) begin
    if (i_step) hist_r <= window[HIST+LANES-1:LANES];
  end

  // Balanced adder tree, so that a group costs four adder levels and not a chain of 16.
  function automatic logic [4:0] count_group(input logic [GROUP-1:0] bits);
    logic [7:0][1:0] pairs;
    logic [3:0][2:0] quads;
    logic [1:0][3:0] octets;
    for (int k = 0; k < 8; k++) pairs[k] = 2'(bits[2*k]) + 2'(bits[2*k+1]);
    for (int k = 0; k < 4; k++) quads[k] = 3'(pairs[2*k]) + 3'(pairs[2*k+1]);
    for (int k = 0; k < 2; k++) octets[k] = 4'(quads[2*k]) + 4'(quads[2*k+1]);
    return 5'(octets[0]) + 5'(octets[1]);
  endfunction

  // PARTIAL SUMS
  // Rotations 2 and 3 are the negatives of 0 and 1, so only two sums are kept.
  logic [LANES-1:0][1:0][1:0][GROUPS-1:0][PART_W-1:0] part_nxt, part_r;
  sf_index_t pos1_r, pos2_r;

  for (genvar i = 0; i < LANES; i++) begin : g_part
    always_comb begin
      for (int q = 0; q < 2; q++) begin
        for (int r = 0; r < 2; r++) begin
          for (int g = 0; g < GROUPS; g++) begin
            logic [GROUP-1:0] plus;
            logic [GROUP-1:0] minus;
            for (int j = 0; j < GROUP; j++) begin
              logic [1:0] quadrant;
              logic [1:0] known;
              quadrant = {window[i+g*GROUP+j][1], window[i+g*GROUP+j][1] ^ window[i+g*GROUP+j][0]};
              known = (q == 0) ? HEADER_X[g*GROUP+j] : HEADER_Y[g*GROUP+j];
              plus[j] = quadrant == known + 2'(r);
              minus[j] = quadrant == known + 2'(r + 2);
            end
            part_nxt[i][q][r][g] = PART_W'(count_group(plus)) - PART_W'(count_group(minus));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      part_r <= part_nxt;
      pos1_r <= i_pos;
    end
  end

  // LANE BEST
  cand_t [LANES-1:0] lane_nxt, lane_r;

  // The group sums and the choice among the eight candidates run as balanced trees. On a
  // tie the earlier candidate (tx X before Y, rotation 0 first) is kept.
  for (genvar i = 0; i < LANES; i++) begin : g_lane
    always_comb begin
      cand_t cand[8];
      for (int q = 0; q < 2; q++) begin
        for (int r = 0; r < 2; r++) begin
          logic signed [SCORE_W-1:0] level[GROUPS];
          for (int g = 0; g < GROUPS; g++) level[g] = SCORE_W'($signed(part_r[i][q][r][g]));
          for (int width = GROUPS / 2; width >= 1; width = width / 2) begin
            for (int j = 0; j < width; j++) level[j] = level[2*j] + level[2*j+1];
          end
          cand[4*q+r]   = '{score: level[0], pol: q[0], lane: LANE_W'(i)};
          cand[4*q+r+2] = '{score: -level[0], pol: q[0], lane: LANE_W'(i)};
        end
      end
      for (int width = 4; width >= 1; width = width / 2) begin
        for (int j = 0; j < width; j++) begin
          cand[j] = (cand[2*j+1].score > cand[2*j].score) ? cand[2*j+1] : cand[2*j];
        end
      end
      lane_nxt[i] = cand[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      lane_r <= lane_nxt;
      pos2_r <= pos1_r;
    end
  end

  // BEAT BEST
  cand_t best;

  always_comb begin
    cand_t tree[TREE];
    for (int i = 0; i < TREE; i++) begin
      if (i < LANES) tree[i] = lane_r[i];
      else tree[i] = '{score: SCORE_MIN, pol: 1'b0, lane: '0};
    end
    for (int width = TREE / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        tree[i] = (tree[2*i+1].score > tree[2*i].score) ? tree[2*i+1] : tree[2*i];
      end
    end
    best = tree[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hit <= 1'b0;
      o_pos <= '0;
      o_pol <= 1'b0;
    end else if (i_step) begin
      o_hit <= best.score >= $signed({1'b0, i_thresh});
      o_pos <= pos2_r + sf_index_t'(best.lane);
      o_pol <= best.pol;
    end
  end

endmodule
