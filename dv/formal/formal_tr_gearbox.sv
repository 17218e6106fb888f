// Gearbox at a small size with any count of interpolated samples per clock.
module formal_tr_gearbox
  import pdsp_pkg::*;
#(
    parameter int LANES = 1
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic    [$clog2(2*LANES+1)-1:0]         i_count,
    input sample_t [          2*LANES-1:0][1:0]    i_data,
    input logic                                    i_pick,
    input logic    [  $clog2(2*LANES)-1:0]         i_lane
);

  logic o_valid;
  sample_t [2*LANES-1:0][1:0] o_data;

  pdsp_tr_gearbox #(
      .LANES(LANES)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_count(i_count),
      .i_data (i_data),
      .o_valid(o_valid),
      .o_data (o_data)
  );

  bind pdsp_tr_gearbox pdsp_tr_gearbox_props #(
      .LANES(LANES)
  ) u_props (
      .i_clk,
      .i_rst_n,
      .i_pick(formal_tr_gearbox.i_pick),
      .i_lane(formal_tr_gearbox.i_lane),
      .i_count,
      .i_data,
      .o_valid,
      .o_data
  );

  // START IN RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (i_count <= ($clog2(2 * LANES + 1))'(2 * LANES));
  end

  // INDUCTION HELPERS
  // The samples counted in and not yet out are the held ones and the presented word,
  // and the tracked sample sits at its place among them.
  localparam int N = 2 * LANES;
  logic [15:0] held_total;
  logic [15:0] offset;
  logic [15:0] held_offset;

  assign held_total = 16'(u_dut.occupancy_r) + (u_dut.valid_r ? 16'(N) : 16'd0);
  assign offset = u_dut.u_props.tracked_pos_r - u_dut.u_props.out_count_r;
  assign held_offset = offset - (u_dut.valid_r ? 16'(N) : 16'd0);

  always_ff @(posedge i_clk) begin
    if (i_rst_n && started_r) begin
      assert (u_dut.u_props.in_count_r - u_dut.u_props.out_count_r == held_total);
      if (u_dut.u_props.tracking_r) begin
        assert (offset < held_total);
        if (u_dut.valid_r && offset < 16'(N)) begin
          assert (u_dut.word_r[offset[$clog2(N)-1:0]] == u_dut.u_props.tracked_value_r);
        end else begin
          assert (u_dut.held_r[held_offset[$clog2(N)-1:0]] == u_dut.u_props.tracked_value_r);
        end
      end
    end
  end

endmodule
