// Squared components of one equalizer tap.
module pdsp_eq_check_square
  import pdsp_pkg::*;
(
    input  logic               i_clk,
    input  tap_t               i_tap,
    output logic [2*TAP_W-1:0] o_re,
    output logic [2*TAP_W-1:0] o_im
);

  always_ff @(posedge i_clk) begin
    o_re <= (2 * TAP_W)'(i_tap.re * i_tap.re);
    o_im <= (2 * TAP_W)'(i_tap.im * i_tap.im);
  end

endmodule
