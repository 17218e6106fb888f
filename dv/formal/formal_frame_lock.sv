// Lock machine with any header hits, raw positions advancing one beat per step, and no moves.
module formal_frame_lock
  import pdsp_pkg::*;
#(
    parameter int LANES = 16
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic         [3:0]      i_miss_limit,
    input logic                    i_restart,
    input logic                    i_step,
    input sf_index_t               i_pos,
    input logic         [1:0]      i_hit,
    input sf_index_t    [1:0]      i_hit_pos,
    input logic         [1:0]      i_hit_pol,
    input frame_shift_t [1:0]      i_shift
);

  logic o_locked;
  logic o_header_ok;
  logic o_swapped;
  frame_delay_t [1:0] o_delay;
  logic [1:0][4:0] o_skew;
  sf_index_t o_index;
  logic o_lock_found;
  logic o_lock_lost;
  logic o_pol_same;

  pdsp_frame_lock #(
      .LANES(LANES)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_miss_limit(i_miss_limit),
      .i_restart   (i_restart),
      .i_step      (i_step),
      .i_pos       (i_pos),
      .i_hit       (i_hit),
      .i_hit_pos   (i_hit_pos),
      .i_hit_pol   (i_hit_pol),
      .i_move      (2'b00),
      .i_shift     (i_shift),
      .i_cdc_apply (2'b00),
      .i_cdc_shift ('0),
      .o_locked    (o_locked),
      .o_header_ok (o_header_ok),
      .o_swapped   (o_swapped),
      .o_delay     (o_delay),
      .o_skew      (o_skew),
      .o_index     (o_index),
      .o_lock_found(o_lock_found),
      .o_lock_lost (o_lock_lost),
      .o_pol_same  (o_pol_same)
  );

  // START IN RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // RAW POSITION
  logic seen_r;
  sf_index_t pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= 1'b0;
    end else if (i_step) begin
      seen_r <= 1'b1;
      pos_r  <= i_pos;
    end
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_step && seen_r) assume (i_pos == pos_r + sf_index_t'(LANES));
  end

  // INDUCTION HELPER
  // Each step without a judge brings the expected header one beat closer, so the steps
  // counted and the distance left never add up to more than one superframe.
  sf_index_t distance;

  assign distance = u_dut.expect_r[u_dut.late_y_r] - (pos_r + sf_index_t'(LANES));

  always_ff @(posedge i_clk) begin
    if (i_rst_n) assert (seen_r || u_dut.state_r == 2'd0);
    if (i_rst_n && seen_r && u_dut.state_r != 2'd0 && u_dut.u_props.judging_r) begin
      assert (32'(u_dut.u_props.steps_r) * LANES + 32'(distance) < 32'(SF_LEN));
    end
  end

endmodule
