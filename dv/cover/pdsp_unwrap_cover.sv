// Quadrant jumps of pdsp_unwrap by lane, lane 0 taking its reference from the beat before.
module pdsp_unwrap_cover #(
    parameter int LANES = 80
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             s1_valid_r,
    input logic [1:0][LANES-1:0][1:0]       s1_jump_r
);

  covergroup cg_jump with function sample (int lane, logic [1:0] jump);
    cp_lane: coverpoint lane {bins lane[] = {[0 : LANES - 1]};}
    cp_jump: coverpoint jump {bins up = {1}; bins down = {3};}
    cx_lane_jump: cross cp_lane, cp_jump;
  endgroup

  cg_jump jump = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && s1_valid_r) begin
      for (int p = 0; p < 2; p++) begin
        for (int l = 0; l < LANES; l++) begin
          if (s1_jump_r[p][l] != 2'd0) jump.sample(l, s1_jump_r[p][l]);
        end
      end
    end
  end

endmodule
