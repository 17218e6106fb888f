// Bank swap control, dispersion products and start values of the coefficient writers.
module pdsp_cdc_coef_control
  import pdsp_pkg::*;
  import pdsp_cdc_pkg::*;
#(
    parameter int PAR    = 64,
    parameter int POINTS = 1024
) (
    input logic i_clk,
    input logic i_rst_n,
    input disp_t i_target,
    input disp_t i_mask,
    input carrier_t i_carrier,
    input logic signed [PHASE_W-1:0] i_trim,
    input logic i_boundary,
    output logic o_load,
    output logic o_issue,
    output logic [2*COEF_LANES-1:0][PHASE_W-1:0] o_theta_start,
    output logic [2*COEF_LANES-1:0][PHASE_W-1:0] o_delta_start,
    output logic [2*COEF_LANES-1:0][GROUP_W-1:0] o_group_start,
    output logic [PHASE_W-1:0] o_delta_step,
    output logic signed [GROUP_W-1:0] o_group_up_step,
    output logic signed [GROUP_W-1:0] o_group_down_step,
    output logic o_wr_valid,  // at the writers' coefficient outputs
    output logic o_wr_bank,
    output logic [2*COEF_LANES-1:0][$clog2(POINTS/PAR)-1:0] o_wr_word,
    output logic [2*COEF_LANES-1:0][$clog2(PAR)-1:0] o_wr_lane,
    output logic o_bank,
    output logic o_bank_valid,
    output logic o_swap,
    output disp_t o_active_disp,
    output disp_t o_active_mask,
    output carrier_t o_active_carrier,
    output logic signed [PHASE_W-1:0] o_active_trim,
    output logic o_target_active
);

  localparam int SLOTS = POINTS / PAR;
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int LANE_W = $clog2(PAR);
  localparam int POINT_W = $clog2(POINTS);
  localparam int WRITERS = 2 * COEF_LANES;
  localparam int STEPS = POINTS / (2 * COEF_LANES);
  localparam int STEP_W = $clog2(STEPS + 32);
  localparam int ISSUE_FIRST = 6;
  localparam int ISSUE_LAST = ISSUE_FIRST + STEPS - 1;
  localparam int WRITE_DEPTH = 1 + SINCOS_DEPTH;
  localparam int FILL_LAST = ISSUE_LAST + WRITE_DEPTH;

  // Dispersion constant for this size, split so that each product fits one stage
  localparam longint RATIO = 64'(1024 / POINTS);
  localparam longint K_N = K_Q * RATIO * RATIO;
  localparam int K_SPLIT = 20;
  localparam logic signed [K_SPLIT:0] K_LO = {1'b0, K_N[K_SPLIT-1:0]};
  localparam logic signed [K_SPLIT:0] K_HI = {1'b0, K_N[2*K_SPLIT-1:K_SPLIT]};
  localparam int PROD_W = DISP_W + K_SPLIT + 1;
  localparam int KSUM_W = DISP_W + 2 * K_SPLIT + 1;
  localparam logic [PHASE_W-1:0] LINEAR = PHASE_W'(64'd3 << 28);  // d * 2^32 / POINTS

  typedef enum logic [1:0] {
    IDLE_EMPTY,
    IDLE_FILLING,
    IDLE_READY
  } idle_e;

  // BANK CONTROL
  idle_e idle_r;
  disp_t fill_disp_r;
  disp_t fill_mask_r;
  carrier_t fill_carrier_r;
  logic signed [PHASE_W-1:0] fill_trim_r;
  disp_t active_disp_r;
  disp_t active_mask_r;
  carrier_t active_carrier_r;
  logic signed [PHASE_W-1:0] active_trim_r;
  logic is_active;
  logic is_filling;
  logic active_valid_r;
  logic bank_r;
  logic swap_r;
  logic [STEP_W-1:0] step_r;
  logic start_fill;
  logic drop_fill;
  logic swap_now;

  assign is_active = active_valid_r && i_target == active_disp_r && i_mask == active_mask_r &&
      i_carrier == active_carrier_r && i_trim == active_trim_r;
  assign is_filling = i_target == fill_disp_r && i_mask == fill_mask_r &&
      i_carrier == fill_carrier_r && i_trim == fill_trim_r;

  always_comb begin
    start_fill = 1'b0;
    drop_fill  = 1'b0;
    if (idle_r == IDLE_EMPTY) begin
      start_fill = !is_active;
    end else if (!is_filling) begin
      drop_fill  = is_active;
      start_fill = !drop_fill;
    end
  end

  assign swap_now = idle_r == IDLE_READY && !start_fill && !drop_fill &&
      (i_boundary || !active_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= IDLE_EMPTY;
      fill_disp_r <= '0;
      fill_mask_r <= '0;
      fill_carrier_r <= '0;
      fill_trim_r <= '0;
      active_disp_r <= '0;
      active_mask_r <= '0;
      active_carrier_r <= '0;
      active_trim_r <= '0;
      active_valid_r <= 1'b0;
      bank_r <= 1'b0;
      swap_r <= 1'b0;
      step_r <= '0;
    end else begin
      swap_r <= swap_now;
      if (start_fill) begin
        idle_r <= IDLE_FILLING;
        fill_disp_r <= i_target;
        fill_mask_r <= i_mask;
        fill_carrier_r <= i_carrier;
        fill_trim_r <= i_trim;
        step_r <= '0;
      end else if (drop_fill) begin
        idle_r <= IDLE_EMPTY;
      end else if (swap_now) begin
        idle_r <= IDLE_EMPTY;
        bank_r <= !bank_r;
        active_disp_r <= fill_disp_r;
        active_mask_r <= fill_mask_r;
        active_carrier_r <= fill_carrier_r;
        active_trim_r <= fill_trim_r;
        active_valid_r <= 1'b1;
      end else if (idle_r == IDLE_FILLING) begin
        step_r <= step_r + 1'b1;
        if (step_r == STEP_W'(FILL_LAST)) idle_r <= IDLE_READY;
      end
    end
  end

  // K*D OF THE PHASE AND OF THE MASK
  logic signed [PROD_W-1:0] prod_lo_r;
  logic signed [PROD_W-1:0] prod_hi_r;
  logic signed [KSUM_W-1:0] kd_sum_r;
  logic signed [PHASE_W-1:0] kd_r;
  logic signed [PHASE_W-1:0] kd_shifted;
  logic signed [PROD_W-1:0] mask_lo_r;
  logic signed [PROD_W-1:0] mask_hi_r;
  logic signed [KSUM_W-1:0] km_sum_r;
  logic [PHASE_W-1:0] km_abs_r;
  logic signed [PHASE_W-1:0] km_shifted;

  assign kd_shifted = PHASE_W'(kd_sum_r >>> K_FRAC);
  assign km_shifted = PHASE_W'(km_sum_r >>> K_FRAC);

  always_ff @(posedge i_clk) begin
    prod_lo_r <= fill_disp_r * K_LO;
    prod_hi_r <= fill_disp_r * K_HI;
    kd_sum_r <= (KSUM_W'(prod_hi_r) <<< K_SPLIT) + KSUM_W'(prod_lo_r) + KSUM_W'(1 << (K_FRAC - 1));
    kd_r <= kd_shifted;
    mask_lo_r <= fill_mask_r * K_LO;
    mask_hi_r <= fill_mask_r * K_HI;
    km_sum_r <= (KSUM_W'(mask_hi_r) <<< K_SPLIT) + KSUM_W'(mask_lo_r) + KSUM_W'(1 << (K_FRAC - 1));
    km_abs_r <= km_shifted[PHASE_W-1] ? -km_shifted : km_shifted;
  end

  // CARRIER TERMS
  // The phase products wrap at 32 bits like the recursion, so the start values stay exact.
  logic [PHASE_W-1:0] kd_carrier_r;
  logic [PHASE_W-1:0] linear_r;
  logic signed [GROUP_W-1:0] km_carrier_r;

  always_ff @(posedge i_clk) begin
    kd_carrier_r <= kd_r * PHASE_W'(fill_carrier_r);
    linear_r <= LINEAR + (kd_carrier_r << 1) + fill_trim_r;
    km_carrier_r <= $signed({1'b0, DELAY_W'(km_abs_r)}) * GROUP_W'(fill_carrier_r);
  end

  // START VALUES
  // Lanes 0 to 3 run up from bin 0, lanes 4 to 7 down from bin -1. The start values are not
  // registered, because linear_r settles only in the step in which the writers load them.
  logic issue;
  logic [POINT_W-1:0] base;

  assign issue = idle_r == IDLE_FILLING && !start_fill && !drop_fill &&
      step_r >= STEP_W'(ISSUE_FIRST) && step_r <= STEP_W'(ISSUE_LAST);
  assign base = POINT_W'(step_r - STEP_W'(ISSUE_FIRST)) << $clog2(COEF_LANES);

  always_comb begin
    for (int g = 0; g < COEF_LANES; g++) begin
      o_theta_start[g] = kd_r * PHASE_W'(g * g) - linear_r * PHASE_W'(g);
      o_delta_start[g] = kd_r * PHASE_W'(8 * g + 16) - linear_r * PHASE_W'(4);
      o_group_start[g] = GROUP_W'(km_abs_r) * GROUP_W'(g) - km_carrier_r;
      o_theta_start[COEF_LANES+g] = kd_r * PHASE_W'((g + 1) * (g + 1)) + linear_r * PHASE_W'(g + 1);
      o_delta_start[COEF_LANES+g] = kd_r * PHASE_W'(8 * g + 24) + linear_r * PHASE_W'(4);
      o_group_start[COEF_LANES+g] = -(GROUP_W'(km_abs_r) * GROUP_W'(g + 1)) - km_carrier_r;
    end
  end

  assign o_load = step_r == STEP_W'(ISSUE_FIRST - 1);
  assign o_issue = issue;
  assign o_delta_step = kd_r <<< 5;
  assign o_group_up_step = GROUP_W'(km_abs_r) << 2;
  assign o_group_down_step = -(GROUP_W'(km_abs_r) << 2);

  // WRITE ADDRESS
  // The step base is delayed to the writers' outputs and the eight addresses are formed from
  // it in the last stage, which keeps 8 bits per stage in place of 80.
  logic [WRITE_DEPTH-1:0] wr_valid_r;
  logic [WRITE_DEPTH-2:0][POINT_W-1:0] base_r;
  logic [WRITERS-1:0][SLOT_BITS-1:0] wr_word_r;
  logic [WRITERS-1:0][LANE_W-1:0] wr_lane_r;

  always_ff @(posedge i_clk) begin
    base_r <= {base_r[WRITE_DEPTH-3:0], base};
    for (int w = 0; w < WRITERS; w++) begin
      logic [POINT_W-1:0] bin;
      bin = (w < COEF_LANES) ? base_r[WRITE_DEPTH-2] + POINT_W'(w) :
          -(base_r[WRITE_DEPTH-2] + POINT_W'(w - COEF_LANES + 1));
      wr_word_r[w] <= SLOT_BITS'(bitrev(int'(bin[SLOT_BITS-1:0]), SLOT_BITS));
      wr_lane_r[w] <= bin[POINT_W-1:SLOT_BITS];
    end
    if (!i_rst_n || start_fill || drop_fill) wr_valid_r <= '0;
    else wr_valid_r <= {wr_valid_r[WRITE_DEPTH-2:0], issue};
  end

  // OUTPUTS
  assign o_wr_valid       = wr_valid_r[WRITE_DEPTH-1];
  assign o_wr_bank        = !bank_r;
  assign o_wr_word        = wr_word_r;
  assign o_wr_lane        = wr_lane_r;
  assign o_bank           = bank_r;
  assign o_bank_valid     = active_valid_r;
  assign o_swap           = swap_r;
  assign o_active_disp    = active_disp_r;
  assign o_active_mask    = active_mask_r;
  assign o_active_carrier = active_carrier_r;
  assign o_active_trim    = active_trim_r;
  assign o_target_active  = is_active;

  // ASSERTIONS
  initial assert (SLOTS >= COEF_LANES && POINTS >= 64 && POINTS <= 1024 && WRITE_DEPTH >= 3);

  // The idle bank is never written while it is in use.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !swap_now || wr_valid_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_swap || o_bank_valid);

endmodule
