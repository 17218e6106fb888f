// The superframe lock machine judges each expected header within one superframe, bound into the unit.
module pdsp_frame_lock_props
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    localparam int BOUND = SF_LEN / LANES + 1  // steps between two judges without a move
) (
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_step,
    input logic      i_restart,
    input logic      i_move_any,
    input logic      o_locked,
    input logic      o_header_ok,
    input logic      judging,  // in CONFIRM or LOCKED
    input logic      judge,  // the expected header ends in this beat
    input logic [3:0] miss_r
);

  // Steps since the machine last entered CONFIRM or judged a header. A restart or a
  // move starts the count again, because a move shifts the expected header.
  logic [15:0] steps_r;
  logic judging_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r   <= '0;
      judging_r <= 1'b0;
    end else begin
      judging_r <= judging;
      if (!judging || !judging_r || i_restart || i_move_any || (i_step && judge)) steps_r <= '0;
      else if (i_step) steps_r <= steps_r + 16'd1;
    end
  end

  // A judged header ends CONFIRM, and in LOCKED it either passes or counts a miss.
  logic judged_r;
  logic locked_r;
  logic [3:0] miss_before_r;
  logic outcome;

  always_ff @(posedge i_clk) begin
    judged_r <= i_rst_n && judging && i_step && judge && !i_restart;
    locked_r <= o_locked;
    miss_before_r <= miss_r;
  end

  assign outcome = locked_r ? (!judging || (o_header_ok && miss_r == '0) ||
                               miss_r == miss_before_r + 4'd1) : (!judging || o_locked);

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (steps_r <= 16'(BOUND));
      assert (!judged_r || outcome);
    end
  end
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  p_judge_within_superframe :
  assert property (steps_r <= 16'(BOUND));
  p_judge_outcome :
  assert property (judged_r |-> outcome);
`endif

endmodule
