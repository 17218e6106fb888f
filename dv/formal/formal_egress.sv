// Egress at a small size with any stall pattern, datapath resets and superframe phase.
module formal_egress
  import pdsp_pkg::*;
#(
    parameter int LANES = 2,
    parameter int DEPTH = 2
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_dp_rst_req,
    input egress_cfg_t            i_cfg,
    input logic                   i_valid,
    input sf_index_t              i_index,
    input frame_sym_t [LANES-1:0] i_x,
    input frame_sym_t [LANES-1:0] i_y,
    input logic                   i_trunc_pending,
    input logic                   i_tready,
    input logic                   i_pick,
    input logic [$clog2(LANES)-1:0] i_lane
);

  logic o_dp_rst_done;
  logic o_trunc_taken;
  logic o_tvalid;
  logic [2*LANES*SLOT_W-1:0] o_tdata;
  logic [2*LANES*SLOT_W/8-1:0] o_tkeep;
  logic o_tlast;
  logic [1:0] o_tuser;
  egress_status_t o_status;

  pdsp_egress #(
      .LANES(LANES),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dp_rst_req   (i_dp_rst_req),
      .o_dp_rst_done  (o_dp_rst_done),
      .i_cfg          (i_cfg),
      .i_valid        (i_valid),
      .i_index        (i_index),
      .i_x            (i_x),
      .i_y            (i_y),
      .i_trunc_pending(i_trunc_pending),
      .o_trunc_taken  (o_trunc_taken),
      .o_tvalid       (o_tvalid),
      .i_tready       (i_tready),
      .o_tdata        (o_tdata),
      .o_tkeep        (o_tkeep),
      .o_tlast        (o_tlast),
      .o_tuser        (o_tuser),
      .o_status       (o_status)
  );

  bind pdsp_egress pdsp_egress_props #(
      .LANES(LANES),
      .DEPTH(DEPTH)
  ) u_props (
      .i_clk,
      .i_rst_n,
      .i_pick(formal_egress.i_pick),
      .i_lane(formal_egress.i_lane),
      .local_rst_n,
      .wr_en,
      .rd_en,
      .occupancy_r,
      .a_valid_r,
      .a_mask_r,
      .a_pair_r,
      .b_valid_r,
      .b_start_r,
      .b_count_r,
      .take,
      .open_r,
      .hold_r,
      .fill_r,
      .overflow,
      .o_tvalid,
      .i_tready,
      .o_tdata,
      .o_tkeep
  );

  // START IN RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // INPUT RULES
  // Beats follow one another in index order, and every lane of a beat is kept, as
  // frame delivers a locked superframe.
  logic seen_r;
  sf_index_t next_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
    end else if (i_valid) begin
      seen_r <= 1'b1;
      next_index_r <= i_index + sf_index_t'(LANES);
    end
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_valid && seen_r) assume (i_index == next_index_r);
    for (int k = 0; k < LANES; k++) assume (i_x[k].keep && i_y[k].keep);
  end

  // INDUCTION HELPERS
  // The buffer fills to its last place only with the closing word of an overflow, and
  // no superframe with words in the buffer is open then.
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (u_dut.occupancy_r <= ($clog2(DEPTH + 1))'(DEPTH));
      if (u_dut.occupancy_r == ($clog2(DEPTH + 1))'(DEPTH)) begin
        assert (!u_dut.written_r && !u_dut.hold_r);
      end
    end
  end

  // REACH
  always_ff @(posedge i_clk) begin
    if (i_rst_n) cover (u_dut.u_props.present);
  end

endmodule
