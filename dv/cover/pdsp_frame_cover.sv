// Interval decisions and moves of one polarization in pdsp_frame_slip.
module pdsp_frame_cover
  import pdsp_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic   [1:0] o_slip,
    input logic   [1:0] o_erased,
    input logic         o_move,
    input frame_shift_t o_shift
);

  covergroup cg_decision @(posedge i_clk iff i_rst_n);
    cp_corrected: coverpoint o_slip {bins one = {1}; bins two = {2};}
    cp_erased: coverpoint o_erased {bins one = {1}; bins two = {2};}
  endgroup

  // The offset is sampled as an int, because Verilator never matches a negative bin of
  // a signed vector coverpoint.
  covergroup cg_move with function sample (int offset);
    cp_offset: coverpoint offset {
      bins back_two = {-2};
      bins back_one = {-1};
      bins ahead_one = {1};
      bins ahead_two = {2};
    }
  endgroup

  cg_decision decision = new;
  cg_move move = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && o_move) move.sample(int'(o_shift));
  end

endmodule
