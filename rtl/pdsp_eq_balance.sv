// Tap balance of the equalizer for the direction of a tap move.
module pdsp_eq_balance
  import pdsp_pkg::*;
#(
    parameter int TAPS = 15,
    localparam int BALANCE_W = TAP_W + 8
) (
    input  logic                        i_clk,
    input  tap_t                        i_taps   [4][TAPS],
    output logic signed [BALANCE_W-1:0] o_balance            // three clocks after i_taps
);

  localparam int CENTRE_TAP = TAPS / 2;

  // TAP BALANCE
  // Sum of |re| + |im| over the taps after the centre minus those before it, in all four
  // filters. It settles within four clocks of a tap write, well before the rules read it.
  localparam int SIDE_TERMS = 4 * (TAPS - 1);

  logic signed [SIDE_TERMS-1:0][TAP_W+1:0] side_terms;

  function automatic logic [TAP_W:0] magnitude(input logic signed [TAP_W-1:0] value);
    return value[TAP_W-1] ? (TAP_W + 1)'(-(TAP_W + 1)'(value)) : (TAP_W + 1)'(value);
  endfunction

  always_comb begin
    for (int f = 0; f < 4; f++) begin
      for (int n = 0; n < TAPS - 1; n++) begin
        int tap;
        logic signed [TAP_W+1:0] size;
        tap = (n < CENTRE_TAP) ? n : n + 1;
        size = (TAP_W + 2)'(magnitude(i_taps[f][tap].re)) +
            (TAP_W + 2)'(magnitude(i_taps[f][tap].im));
        side_terms[f*(TAPS-1)+n] = (tap < CENTRE_TAP) ? -size : size;
      end
    end
  end

  pdsp_adder_tree #(
      .N     (SIDE_TERMS),
      .IN_W  (TAP_W + 2),
      .OUT_W (BALANCE_W),
      .GROUP (4),
      .STAGES(3)
  ) u_balance (
      .i_clk  (i_clk),
      .i_terms(side_terms),
      .o_sum  (o_balance)
  );

endmodule
