// Block-end rules and re-seeded taps of the equalizer.
module pdsp_eq_rules
  import pdsp_pkg::*;
#(
    parameter int TAPS = 15,
    localparam int W_W = 24,
    localparam int BALANCE_W = TAP_W + 8
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input logic [3:0] i_div_blocks,
    input logic [3:0] i_cma_blocks,
    input logic    i_restart,
    input logic    i_dd,
    input logic    i_freeze,
    input logic    i_pol_same,
    input logic signed [W_W-1:0] i_w_re[4][TAPS],
    input logic signed [W_W-1:0] i_w_im[4][TAPS],
    input logic signed [BALANCE_W-1:0] i_balance,

    // checks of the block end
    input logic        i_check_valid,
    input logic        i_over,
    input logic        i_dc_singular,
    input logic [15:0] i_tap_energy,
    input logic [15:0] i_err_power,
    input logic        i_check_dd,
    input logic [15:0] i_mod_power,

    // re-seeds
    output logic                  o_reseed,
    output logic        [    3:0] o_seed,              // [filter]
    output logic signed [W_W-1:0] o_seed_re[4][TAPS],
    output logic signed [W_W-1:0] o_seed_im[4][TAPS],

    output logic       o_dd,
    output eq_status_t o_status
);

  localparam int CENTRE_TAP = TAPS / 2;
  localparam logic [15:0] CALM_POWER = 16'd16384;  // an SNR of 9 dB
  localparam logic [15:0] HIGH_POWER = 16'd20480;  // an SNR of 8 dB
  localparam logic [15:0] MODULUS_POWER = 16'd8192;  // CMA error of a garbled modulus
  localparam logic signed [W_W-1:0] W_ONE = W_W'(1 << (W_W - 2));
  localparam int W_MAX = (1 << (W_W - 1)) - 1;

  logic restart;
  logic move;
  logic diverge;
  logic singular;
  logic signed [2:0] move_by;

  // MOVE
  // Once DD has given 16 calm blocks in a row, a block of DD errors far above the noise,
  // with a CMA error showing that the modulus is garbled too, means that the symbols sit
  // a half symbol away from where the taps expect them, which an oscillator step through
  // dispersion causes. A carrier fault leaves the modulus alone and moves nothing. Two
  // such blocks in a row move the taps by one position towards the lighter side, then
  // by two the other way, then back, one trial per two blocks of new beats, and the
  // cycle repeats while the error stays high. Before the calm blocks DD may still be
  // pulling in the phase, so nothing moves.
  // The high level is 2.5 times the noise of calm blocks and at least HIGH_POWER. A fixed
  // level that is safe on a 10 dB link misses many garbled blocks of a clean link, which
  // can read as low as 22,000 after an oscillator step.
  logic [3:0] move_calm_r;
  logic move_ready_r;
  logic move_armed_r;
  logic [1:0] move_trial_r;
  logic move_right_r;
  logic move_high;
  logic [15:0] move_noise_r;  // smoothed err_power of calm DD blocks
  logic [16:0] move_noise_diff;
  logic [17:0] move_level;
  logic move_calm;

  assign move_calm = i_check_dd && i_err_power < CALM_POWER;
  assign move_noise_diff = {1'b0, i_err_power} - {1'b0, move_noise_r};
  assign move_level = {1'b0, move_noise_r, 1'b0} + 18'(move_noise_r >> 1);
  assign move_high = 18'(i_err_power) > move_level && i_err_power > HIGH_POWER
      && i_mod_power > MODULUS_POWER;
  assign move = i_check_valid && !i_freeze && !diverge && !i_restart && i_check_dd
      && move_high && move_ready_r && move_armed_r;

  always_comb begin
    logic right;
    right = (move_trial_r == 2'd0) ? i_balance <= 0 : move_right_r;
    case (move_trial_r)
      2'd1: move_by = right ? -3'sd2 : 3'sd2;
      default: move_by = right ? 3'sd1 : -3'sd1;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      move_calm_r  <= '0;
      move_ready_r <= 1'b0;
      move_armed_r <= 1'b0;
      move_trial_r <= '0;
      move_right_r <= 1'b0;
      move_noise_r <= CALM_POWER;
    end else if (i_check_valid && !i_freeze) begin
      if (move_calm) begin
        move_noise_r <= 16'($signed({1'b0, move_noise_r}) + ($signed(move_noise_diff) >>> 4));
      end
      if (!move_calm) move_calm_r <= '0;
      else if (move_calm_r != '1) move_calm_r <= move_calm_r + 4'd1;
      if (!i_check_dd) move_ready_r <= 1'b0;
      else if (move_calm_r == '1 && i_err_power < CALM_POWER) move_ready_r <= 1'b1;
      if (!i_check_dd || !move_high) begin
        move_armed_r <= 1'b0;
        move_trial_r <= '0;
      end else if (move) begin
        move_armed_r <= 1'b0;
        move_trial_r <= (move_trial_r == 2'd2) ? 2'd0 : move_trial_r + 2'd1;
        if (move_trial_r == 2'd0) move_right_r <= i_balance <= 0;
      end else begin
        move_armed_r <= 1'b1;
      end
    end
  end

  // MODE, DIVERGENCE AND SINGULARITY
  logic [3:0] over_count_r;
  logic [4:0] blocks_r;
  logic [4:0] blocks_next;
  logic pol_same_r;
  logic converged_r;
  logic diverged_r;
  logic singular_r;
  logic [15:0] tap_energy_r;
  logic [15:0] err_power_r;

  assign diverge = i_check_valid && !i_freeze && i_over && i_div_blocks != '0
      && ({1'b0, over_count_r} + 5'd1 >= {1'b0, i_div_blocks});
  assign singular = i_check_valid && !i_freeze && !diverge && !i_restart && !move
      && (i_dc_singular || pol_same_r);
  assign restart = i_restart || diverge;
  assign o_reseed = restart || singular || move;
  assign blocks_next = (blocks_r == 5'd31) ? blocks_r : blocks_r + 5'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      over_count_r <= '0;
      blocks_r <= '0;
      o_dd <= 1'b0;
      converged_r <= 1'b0;
      pol_same_r <= 1'b0;
      diverged_r <= 1'b0;
      singular_r <= 1'b0;
      tap_energy_r <= '0;
      err_power_r <= '0;
    end else begin
      diverged_r <= diverge;
      singular_r <= singular;

      if (i_pol_same) pol_same_r <= 1'b1;
      else if (singular || restart) pol_same_r <= 1'b0;

      if (i_check_valid) begin
        tap_energy_r <= i_tap_energy;
        err_power_r  <= i_err_power;
      end

      if (restart) begin
        over_count_r <= '0;
        blocks_r <= '0;
        o_dd <= 1'b0;
        converged_r <= 1'b0;
      end else if (i_check_valid) begin
        blocks_r <= blocks_next;
        o_dd <= i_dd && blocks_next >= {1'b0, i_cma_blocks};
        converged_r <= blocks_next >= {1'b0, i_cma_blocks} && !i_over;
        if (!i_freeze) over_count_r <= i_over ? over_count_r + 4'd1 : '0;
      end
    end
  end

  assign o_status.dd = o_dd;
  assign o_status.converged = converged_r;
  assign o_status.diverged = diverged_r;
  assign o_status.singular = singular_r;
  assign o_status.tap_energy = tap_energy_r;
  assign o_status.err_power = err_power_r;

  // RE-SEEDS
  assign o_seed[FILTER_XX] = restart || move;
  assign o_seed[FILTER_XY] = restart || move;
  assign o_seed[FILTER_YX] = o_reseed;
  assign o_seed[FILTER_YY] = o_reseed;

  function automatic logic signed [W_W-1:0] negate(input logic signed [W_W-1:0] value);
    return (value == W_W'(-W_MAX - 1)) ? W_W'(W_MAX) : -value;
  endfunction

  // A move takes every filter's taps from move_by positions earlier, with zeros
  // shifted in at the edge.
  function automatic logic signed [W_W-1:0] moved(input logic signed [W_W-1:0] taps[TAPS],
                                                  input int n, input logic signed [2:0] by);
    int from;
    from = n - int'(by);
    return (from >= 0 && from < TAPS) ? taps[from] : '0;
  endfunction

  for (genvar f = 0; f < 4; f++) begin : g_filter
    for (genvar n = 0; n < TAPS; n++) begin : g_tap
      localparam bit CENTRE = (f == FILTER_XX || f == FILTER_YY) && n == CENTRE_TAP;

      // Singularity: w_yy(n) = conj(w_xx(N-1-n)) and w_yx(n) = -conj(w_xy(N-1-n))
      if (f == FILTER_YY) begin : g_seed_yy
        assign o_seed_re[f][n] = restart ? W_W'(CENTRE ? W_ONE : '0) : move ? moved(
            i_w_re[f], n, move_by
        ) : i_w_re[FILTER_XX][TAPS-1-n];
        assign o_seed_im[f][n] = restart ? '0 : move ? moved(
            i_w_im[f], n, move_by
        ) : negate(
            i_w_im[FILTER_XX][TAPS-1-n]
        );
      end else if (f == FILTER_YX) begin : g_seed_yx
        assign o_seed_re[f][n] = restart ? '0 : move ? moved(
            i_w_re[f], n, move_by
        ) : negate(
            i_w_re[FILTER_XY][TAPS-1-n]
        );
        assign o_seed_im[f][n] = restart ? '0 : move ? moved(
            i_w_im[f], n, move_by
        ) : i_w_im[FILTER_XY][TAPS-1-n];
      end else begin : g_seed_x
        assign o_seed_re[f][n] = restart ? W_W'(CENTRE ? W_ONE : '0) : moved(i_w_re[f], n, move_by);
        assign o_seed_im[f][n] = restart ? '0 : moved(i_w_im[f], n, move_by);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_reseed_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({diverge, singular, move}));
`endif

endmodule
