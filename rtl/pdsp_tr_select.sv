// Input window and the four taps of each interpolator lane.
module pdsp_tr_select
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter longint T_NOM = 64'd4325947388,
    parameter longint T_LIMIT = 64'd1297784,
    parameter int SEL_W = 2,
    parameter int MU_W = 10,
    localparam int N = 2 * LANES,
    localparam int COUNT_W = $clog2(N + 1)
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_valid,
    input  sample_t [      N-1:0]                 i_x,
    input  sample_t [      N-1:0]                 i_y,
    input  logic    [COUNT_W-1:0]                 i_count,
    input  logic    [      N-1:0][SEL_W-1:0]      i_sel,
    input  logic    [      N-1:0][ MU_W-1:0]      i_mu,
    output logic    [COUNT_W-1:0]                 o_count,  // with the taps
    output logic    [      N-1:0][ MU_W-1:0]      o_mu,
    output sample_t [      N-1:0][      3:0][1:0] o_taps    // [lane][tap][x, y]
);

  typedef sample_t [1:0] pair_t;

  // INPUT WINDOW
  // Element 0 is x(-1), elements 1 .. N the word in process, then two of the next.
  pair_t [N-1:0] current_r;
  pair_t edge_r;
  logic primed_r;
  pair_t [N+2:0] window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_r   <= '0;
      primed_r <= 1'b0;
    end else if (i_valid) begin
      edge_r   <= primed_r ? current_r[N-1] : '0;
      primed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int i = 0; i < N; i++) current_r[i] <= {i_x[i], i_y[i]};
      window_r[0] <= edge_r;
      for (int i = 0; i < N; i++) window_r[i+1] <= current_r[i];
      window_r[N+1] <= {i_x[0], i_y[0]};
      window_r[N+2] <= (N > 1) ? {i_x[1], i_y[1]} : {i_x[0], i_y[0]};
    end
  end

  // TAP SELECTION
  logic [COUNT_W-1:0] count_d_r;
  logic [N-1:0][MU_W-1:0] mu_d_r;
  pair_t [N-1:0][3:0] taps_r;

  always_ff @(posedge i_clk) begin
    count_d_r <= i_count;
    mu_d_r <= i_mu;
  end

  // Each tap picks among the few window positions that its select reaches, so the
  // multiplexer stays small instead of spanning the whole window.
  for (genvar j = 0; j < N; j++) begin : g_select
    localparam int LO = int'((longint'(j) * (T_NOM - T_LIMIT)) >> 32) - j;

    for (genvar k = 0; k < 4; k++) begin : g_tap
      pair_t [(1<<SEL_W)-1:0] choice;

      for (genvar s = 0; s < (1 << SEL_W); s++) begin : g_choice
        localparam int INDEX = (j + LO + s + k > N + 2) ? N + 2 : j + LO + s + k;
        assign choice[s] = window_r[INDEX];
      end

      always_ff @(posedge i_clk) taps_r[j][k] <= choice[i_sel[j]];
    end
  end

  assign o_count = count_d_r;
  assign o_mu = mu_d_r;
  assign o_taps = taps_r;

endmodule
