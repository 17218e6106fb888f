// Elastic buffer bounds and symbol order of pdsp_egress, bound into the unit.
module pdsp_egress_props
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter bit SWEEP = 1'b0,  // pick every lane in turn, for simulation
    parameter int DEPTH = 80,
    localparam int SYM_W = 2 * OLLR_W + 1,
    localparam int PAIR_W = 2 * SYM_W,
    localparam int COUNT_W = $clog2(LANES + 1),
    localparam int OCC_W = $clog2(DEPTH + 1),
    localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // choice of the tracked symbol, free in the proof
    input logic              i_pick,
    input logic [LANE_W-1:0] i_lane,

    input logic                             local_rst_n,
    input logic                             wr_en,
    input logic                             rd_en,
    input logic [                OCC_W-1:0] occupancy_r,
    input logic                             a_valid_r,
    input logic [                LANES-1:0] a_mask_r,
    input logic [    LANES-1:0][PAIR_W-1:0] a_pair_r,
    input logic                             b_valid_r,
    input logic                             b_start_r,
    input logic [              COUNT_W-1:0] b_count_r,
    input logic                             take,
    input logic                             open_r,
    input logic                             hold_r,
    input logic [              COUNT_W-1:0] fill_r,
    input logic                             overflow,
    input logic                             o_tvalid,
    input logic                             i_tready,
    input logic [    2*LANES*SLOT_W-1:0]    o_tdata,
    input logic [2*LANES*SLOT_W/8-1:0]      o_tkeep
);

  // SYMBOL POSITIONS
  // Every symbol taken into the packer is numbered, and so is every symbol accepted at
  // the stream. Both counts restart together whenever the path holds nothing, and a
  // drop by design (overflow, or a start that abandons an unfinished superframe)
  // suspends the check until then.
  logic [15:0] in_count_r;
  logic [15:0] out_count_r;
  logic disturbed_r;
  logic quiet;
  logic drop;
  logic accept;
  logic [COUNT_W-1:0] out_count;

  assign quiet = occupancy_r == '0 && !o_tvalid && !a_valid_r && !b_valid_r && fill_r == '0 &&
      !hold_r && !open_r;
  assign drop = overflow || (take && b_start_r && (open_r || fill_r != '0));
  assign accept = o_tvalid && i_tready;

  always_comb begin
    out_count = '0;
    for (int k = 0; k < LANES; k++) if (o_tkeep[2*k]) out_count = COUNT_W'(k + 1);
  end

  // TRACKED SYMBOL
  logic candidate_r;
  logic [COUNT_W-1:0] candidate_rank_r;
  logic [PAIR_W-1:0] candidate_value_r;
  logic tracking_r;
  logic [15:0] tracked_pos_r;
  logic [PAIR_W-1:0] tracked_value_r;
  logic [COUNT_W-1:0] rank;
  logic present;
  logic [15:0] offset;
  logic [PAIR_W-1:0] presented;

  logic [LANE_W-1:0] lane;
  logic [LANE_W-1:0] sweep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || int'(sweep_r) == LANES - 1) sweep_r <= '0;
    else sweep_r <= sweep_r + 1'b1;
  end

  assign lane = SWEEP ? sweep_r : i_lane;

  always_comb begin
    rank = '0;
    for (int k = 0; k < LANES; k++) if (k < int'(lane) && a_mask_r[k]) rank = rank + 1'b1;
  end

  assign offset = tracked_pos_r - out_count_r;
  assign present = tracking_r && accept && offset < 16'(out_count);
  always_comb begin
    presented = '0;
    for (int k = 0; k < LANES; k++) begin
      if (16'(k) == offset) begin
        presented = {o_tdata[SLOT_W*(LANES+k)+:SYM_W], o_tdata[SLOT_W*k+:SYM_W]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!local_rst_n) begin
      in_count_r <= '0;
      out_count_r <= '0;
      disturbed_r <= 1'b0;
      candidate_r <= 1'b0;
      tracking_r <= 1'b0;
    end else if (quiet) begin
      in_count_r <= '0;
      out_count_r <= '0;
      disturbed_r <= 1'b0;
      candidate_r <= 1'b0;
      tracking_r <= 1'b0;
    end else begin
      if (take) in_count_r <= in_count_r + 16'(b_count_r);
      if (accept) out_count_r <= out_count_r + 16'(out_count);
      if (drop) disturbed_r <= 1'b1;

      candidate_r <= a_valid_r && i_pick && a_mask_r[lane] && !tracking_r && !candidate_r &&
          !disturbed_r && !drop;
      candidate_rank_r <= rank;
      candidate_value_r <= a_pair_r[lane];

      if (drop || present) tracking_r <= 1'b0;
      else if (candidate_r && take && !disturbed_r) tracking_r <= 1'b1;
      if (candidate_r) begin
        tracked_pos_r   <= in_count_r + 16'(candidate_rank_r);
        tracked_value_r <= candidate_value_r;
      end
    end
  end

  // PROPERTIES
  // In the proof the same checks are immediate assertions, because the proof tools
  // take no implication.
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (local_rst_n) begin
      assert (!wr_en || occupancy_r < OCC_W'(DEPTH));
      assert (!rd_en || occupancy_r != '0);
`ifndef FORMAL_BUFFER
      assert (!present || presented == tracked_value_r);
      assert (!(tracking_r && !disturbed_r) || offset < 16'h8000);
`endif
    end
  end
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!local_rst_n);

  p_no_write_full :
  assert property (wr_en |-> occupancy_r < OCC_W'(DEPTH));
  p_no_read_empty :
  assert property (rd_en |-> occupancy_r != '0);
  p_symbol_in_order :
  assert property (present |-> presented == tracked_value_r);
  p_symbol_not_passed :
  assert property (tracking_r && !disturbed_r |-> offset < 16'h8000);
`endif

endmodule
