// Carrier bin tracking and the whole-symbol re-centre of the CD response.
module pdsp_cdc_recentre
  import pdsp_pkg::*;
  import pdsp_cdc_pkg::*;
#(
    parameter int POINTS = 1024
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_acquire,         // acquisition measurement starts
    input  logic                      i_done,            // a measurement ended
    input  carrier_t                  i_bin,             // its result
    input  logic                      i_bypass,
    input  logic        [        7:0] i_distance,        // re-centre distance, 1,024-point bins
    input  disp_t                     i_disp,            // target dispersion
    input  logic                      i_steady,          // bank in use equals the target
    input  logic                      i_swap,
    input  carrier_t                  i_active_carrier,
    input  logic signed [PHASE_W-1:0] i_active_trim,
    output logic                      o_start,           // to the measurement
    output logic                      o_acquired,        // acquisition result taken
    output carrier_t                  o_carrier,         // k0
    output logic signed [PHASE_W-1:0] o_trim,            // r
    output logic                      o_arm,             // pulse: the swapped-in bank moves
    output logic signed [        3:0] o_symbols
);

  localparam longint RATIO = 64'(1024 / POINTS);
  localparam int RATIO_LOG = $clog2(1024 / POINTS);
  localparam longint K_N = K_Q * RATIO * RATIO;
  localparam int K_SPLIT = 20;
  localparam logic signed [K_SPLIT:0] K_LO = {1'b0, K_N[K_SPLIT-1:0]};
  localparam logic signed [K_SPLIT:0] K_HI = {1'b0, K_N[2*K_SPLIT-1:K_SPLIT]};
  localparam int PROD_W = DISP_W + K_SPLIT + 1;
  localparam int KSUM_W = DISP_W + 2 * K_SPLIT + 1;
  localparam int RAW_W = PHASE_W + 2;
  localparam int T_W = PHASE_W + 3;
  localparam int MOVE_MAX = 4;
  localparam int DIFF_W = 9;
  localparam int COUNT_W = 8;

  // One symbol of linear phase, round(2^32 * (61.44 / 30.5) / POINTS)
  localparam longint SYM = (64'd8449116 * 64'd1024 + 64'(POINTS / 2)) / 64'(POINTS);
  localparam logic [RAW_W-1:0] CAP = RAW_W'(MOVE_MAX * SYM);

  typedef enum logic [2:0] {
    WAIT,
    SEARCH,
    ROUND,
    TRIM,
    APPLY
  } state_e;

  // MEASUREMENTS
  logic acquiring_r;
  logic tracking_r;
  logic restart_r;
  logic acquired_r;
  logic tracked;

  assign tracked = i_done && !acquiring_r && tracking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acquiring_r <= 1'b0;
      tracking_r  <= 1'b0;
      restart_r   <= 1'b0;
      acquired_r  <= 1'b0;
    end else begin
      if (i_acquire) acquiring_r <= 1'b1;
      else if (i_done) acquiring_r <= 1'b0;
      if (i_done && acquiring_r) tracking_r <= 1'b1;
      restart_r  <= i_done && (acquiring_r || tracking_r) && !i_acquire;
      acquired_r <= i_done && acquiring_r;
    end
  end

  assign o_start = i_acquire || restart_r;
  // Registered, so that the pulse comes with the new k0
  assign o_acquired = acquired_r;

  // K*D OF THE TARGET
  logic signed [PROD_W-1:0] prod_lo_r;
  logic signed [PROD_W-1:0] prod_hi_r;
  logic signed [KSUM_W-1:0] kd_sum_r;
  logic signed [PHASE_W-1:0] kd_r;
  logic [RAW_W-1:0] kd_step_r;  // 2*|KD|

  always_ff @(posedge i_clk) begin
    prod_lo_r <= i_disp * K_LO;
    prod_hi_r <= i_disp * K_HI;
    kd_sum_r <= (KSUM_W'(prod_hi_r) <<< K_SPLIT) + KSUM_W'(prod_lo_r) + KSUM_W'(1 << (K_FRAC - 1));
    kd_r <= PHASE_W'(kd_sum_r >>> K_FRAC);
    kd_step_r <= kd_r[PHASE_W-1] ? RAW_W'(-kd_r) << 1 : RAW_W'(kd_r) << 1;
  end

  // DECISION
  state_e state_r;
  carrier_t carrier_r;
  logic signed [PHASE_W-1:0] trim_r;
  logic signed [DIFF_W-1:0] diff_r;
  logic [DIFF_W-1:0] distance_r;
  logic [COUNT_W-1:0] count_r;
  logic [RAW_W-1:0] raw_r;
  logic [RAW_W-1:0] raw_next_r;
  logic negative_r;
  logic signed [T_W-1:0] t_r;
  logic signed [3:0] symbols_r;
  logic signed [PHASE_W-1:0] trim_new_r;
  logic pending_r;
  carrier_t bin_r;  // latest tracking result
  logic again_r;  // a re-centre was applied, so look again once its bank is in use
  carrier_t source;
  logic look;
  logic signed [DIFF_W-1:0] diff;
  logic [DIFF_W+RATIO_LOG-1:0] scaled;
  logic far;
  logic step;
  logic cancel;

  // A carrier beyond one re-centre is reached by re-centres back to back from the same
  // measurement, one per bank swap, so that the moves of a large step come together.
  assign source = tracked ? i_bin : bin_r;
  assign look = tracked || again_r;
  assign diff = DIFF_W'(source) - DIFF_W'(carrier_r);
  assign scaled = (DIFF_W + RATIO_LOG)'(diff[DIFF_W-1] ? -diff : diff) << RATIO_LOG;
  assign far = i_distance != '0 && scaled > (DIFF_W + RATIO_LOG)'(i_distance);
  assign step = (COUNT_W + 1)'(count_r) < (COUNT_W + 1)'(distance_r) && raw_next_r <= CAP;
  assign cancel = i_acquire || i_done && acquiring_r || i_bypass;

  // Rounds t / SYM half away from zero and clamps to the largest move
  function automatic logic signed [3:0] nearest(input logic signed [T_W-1:0] t);
    logic signed [T_W:0] twice;
    logic signed [  3:0] result;
    twice  = (T_W + 1)'(t) <<< 1;
    result = '0;
    for (int i = 0; i < MOVE_MAX; i++) begin
      if (twice >= (T_W + 1)'((2 * i + 1) * SYM)) result = result + 4'sd1;
      if (twice <= -(T_W + 1)'((2 * i + 1) * SYM)) result = result - 4'sd1;
    end
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WAIT;
      carrier_r <= '0;
      trim_r <= '0;
      pending_r <= 1'b0;
      symbols_r <= '0;
      bin_r <= '0;
      again_r <= 1'b0;
    end else begin
      if (i_done && acquiring_r) begin
        carrier_r <= i_bin;
        trim_r <= '0;
      end
      if (i_swap || cancel) pending_r <= 1'b0;
      if (tracked) bin_r <= i_bin;
      if (cancel || state_r == WAIT && look && i_steady && !pending_r) again_r <= 1'b0;

      unique case (state_r)
        WAIT: begin
          if (look && far && i_steady && !cancel && !pending_r) state_r <= SEARCH;
        end
        SEARCH: begin
          if (cancel) state_r <= WAIT;
          else if (!step) state_r <= ROUND;
        end
        ROUND: begin
          state_r   <= cancel ? WAIT : TRIM;
          symbols_r <= nearest(t_r);
        end
        TRIM: begin
          state_r <= cancel ? WAIT : APPLY;
        end
        APPLY: begin
          state_r <= WAIT;
          if (!cancel && i_steady && count_r != '0) begin
            carrier_r <= carrier_t'(diff_r[DIFF_W-1] ? DIFF_W'(carrier_r) - DIFF_W'(count_r) :
                                    DIFF_W'(carrier_r) + DIFF_W'(count_r));
            trim_r <= trim_new_r;
            pending_r <= symbols_r != '0;
            again_r <= 1'b1;
          end
        end
        default: state_r <= WAIT;
      endcase
    end
  end

  // Steps one bin per clock towards the measured bin while the move stays within the cap.
  always_ff @(posedge i_clk) begin
    if (state_r == WAIT) begin
      diff_r <= diff;
      distance_r <= diff[DIFF_W-1] ? -diff : diff;
      count_r <= '0;
      raw_r <= '0;
      raw_next_r <= kd_step_r;
      negative_r <= diff[DIFF_W-1] ^ kd_r[PHASE_W-1];
    end else if (state_r == SEARCH && step) begin
      count_r <= count_r + 1'b1;
      raw_r <= raw_next_r;
      raw_next_r <= raw_next_r + kd_step_r;
    end
    t_r <= (negative_r ? -T_W'(raw_r) : T_W'(raw_r)) - T_W'(trim_r);
    trim_new_r <= PHASE_W'(T_W'(symbols_r) * T_W'(SYM) - t_r);
  end

  // MOVE AT THE SWAP
  logic arm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) arm_r <= 1'b0;
    else
      arm_r <= i_swap && pending_r && !cancel && i_active_carrier == carrier_r &&
        i_active_trim == trim_r;
  end

  assign o_carrier = carrier_r;
  assign o_trim = trim_r;
  assign o_arm = arm_r;
  assign o_symbols = symbols_r;

  // ASSERTIONS
  initial assert (POINTS >= 64 && POINTS <= 1024 && MOVE_MAX * SYM < (64'd1 << (PHASE_W - 1)));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      2 * longint'(trim_r) <= SYM && -2 * longint'(trim_r) <= SYM);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      symbols_r <= 4'sd4 && symbols_r >= -4'sd4);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == SEARCH |-> raw_r <= CAP);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) again_r |-> tracking_r);

endmodule
