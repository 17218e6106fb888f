// Carrier phase from the weighted, frequency-compensated fourth-power window.
module pdsp_cpe
  import pdsp_pkg::*;
#(
    parameter int LANES = 80
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_valid,
    input beat_side_t             i_side,
    input polar_t     [LANES-1:0] i_x,
    input polar_t     [LANES-1:0] i_y,

    output logic                   o_valid,
    output beat_side_t             o_side,
    output cpe_sym_t   [LANES-1:0] o_x,
    output cpe_sym_t   [LANES-1:0] o_y
);

  localparam int HALF = 5;  // taps each side of the centre
  localparam int TAPS = 2 * HALF + 1;
  localparam int AHEAD = (HALF + LANES - 1) / LANES;  // beats of lookahead
  localparam int HISTORY = 2 * AHEAD;  // beats held, centre beat at AHEAD
  localparam int WINDOW = (HISTORY + 1) * LANES;
  localparam int LATENCY = 9;
  localparam int Z_W = 14;
  localparam int COEF_W = 8;

  typedef logic [TAPS-1:0][COEF_W-1:0] coef_t;

  // TAP COMPENSATION ANGLES
  function automatic coef_t compensation(input freq_t freq);
    coef_t c;
    for (int k = 0; k < TAPS; k++) begin
      logic signed [FREQ_W+3:0] product;
      product = (FREQ_W + 4)'(freq) * (FREQ_W + 4)'(k - HALF) + (FREQ_W + 4)'(32);
      c[k] = COEF_W'(product >>> 6);
    end
    return c;
  endfunction

  // HELD BEATS
  // Angles are reset to zero, so the taps before the first beat after reset read Y = 1.
  logic [1:0][HISTORY*LANES-1:0][ANGLE_W-1:0] angle_r;
  polar_t [HISTORY-1:0][1:0][LANES-1:0] beat_r;
  beat_side_t [HISTORY-1:0] side_r;
  coef_t [HISTORY-1:0] coef_r;
  localparam int FILL_W = $clog2(AHEAD + 1);

  logic [FILL_W-1:0] fill_r;
  logic release_beat;

  assign release_beat = i_valid && fill_r == FILL_W'(AHEAD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      angle_r <= '0;
      fill_r  <= '0;
    end else if (i_valid) begin
      for (int p = 0; p < 2; p++) begin
        angle_r[p] <= angle_r[p] >> (LANES * ANGLE_W);
        for (int l = 0; l < LANES; l++) begin
          angle_r[p][(HISTORY-1)*LANES+l] <= p == 0 ? i_x[l].psi : i_y[l].psi;
        end
      end
      if (fill_r != FILL_W'(AHEAD)) fill_r <= fill_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int b = 0; b < HISTORY - 1; b++) begin
        beat_r[b] <= beat_r[b+1];
        side_r[b] <= side_r[b+1];
        coef_r[b] <= coef_r[b+1];
      end
      beat_r[HISTORY-1] <= {i_y, i_x};
      side_r[HISTORY-1] <= i_side;
      coef_r[HISTORY-1] <= compensation(i_side.freq);
    end
  end

  // WINDOW ANGLES
  logic [1:0][WINDOW-1:0][ANGLE_W-1:0] window;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      window[p][HISTORY*LANES-1:0] = angle_r[p];
      for (int l = 0; l < LANES; l++) begin
        window[p][HISTORY*LANES+l] = p == 0 ? i_x[l].psi : i_y[l].psi;
      end
    end
  end

  // LANES
  logic [1:0][LANES-1:0][Z_W-1:0] angle;

  for (genvar p = 0; p < 2; p++) begin : g_pol
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic [TAPS-1:0][COEF_W-1:0] taps;

      for (genvar k = 0; k < TAPS; k++) begin : g_tap
        assign taps[k] = window[p][AHEAD*LANES+l+k-HALF][COEF_W-1:0];
      end

      pdsp_cpe_lane #(
          .HALF  (HALF),
          .COEF_W(COEF_W)
      ) u_lane (
          .i_clk  (i_clk),
          .i_angle(taps),
          .i_coef (coef_r[AHEAD]),
          .o_angle(angle[p][l])
      );
    end
  end

  // BEAT DELAY
  localparam int DELAY = LATENCY - 1;

  logic [DELAY-1:0] valid_pipe;
  beat_side_t [DELAY-1:0] side_pipe;
  polar_t [DELAY-1:0][1:0][LANES-1:0] beat_pipe;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[DELAY-2:0], release_beat};
    side_pipe <= {side_pipe[DELAY-2:0], side_r[AHEAD]};
    beat_pipe <= {beat_pipe[DELAY-2:0], beat_r[AHEAD]};
  end

  // OUTPUT STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= valid_pipe[DELAY-1];
    o_side <= side_pipe[DELAY-1];
    for (int l = 0; l < LANES; l++) begin
      o_x[l].psi <= beat_pipe[DELAY-1][0][l].psi;
      o_x[l].mag <= beat_pipe[DELAY-1][0][l].mag;
      o_x[l].phi <= QANGLE_W'((angle[0][l] + Z_W'(32)) >> 6);
      o_y[l].psi <= beat_pipe[DELAY-1][1][l].psi;
      o_y[l].mag <= beat_pipe[DELAY-1][1][l].mag;
      o_y[l].phi <= QANGLE_W'((angle[1][l] + Z_W'(32)) >> 6);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
      release_beat, LATENCY
  ));
`endif

endmodule
