// Elastic buffer fill of pdsp_egress and its overflow.
module pdsp_egress_cover #(
    parameter int DEPTH = 80,
    localparam int OCC_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             local_rst_n,
    input logic [OCC_W-1:0] occupancy_r,
    input logic             overflow,
    input logic             wr_en
);

  covergroup cg_fill @(posedge i_clk iff local_rst_n);
    cp_level: coverpoint occupancy_r {bins level[] = {[0 : DEPTH]};}
    cp_overflow: coverpoint overflow {bins seen = {1};}
    cp_overflow_write: coverpoint {overflow, wr_en} {
      bins closing_word = {2'b11};
      bins dropped = {2'b10};
    }
  endgroup

  cg_fill fill = new;

endmodule
