// Feedback gating, gradient pipeline and block control of the equalizer adaptation.
module pdsp_eq_block
  import pdsp_pkg::*;
#(
    parameter int UPDATE_LANES = 8,
    localparam int ERR_W = 13,
    localparam int ESQ_W = 2 * ERR_W + 1
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [4:0] i_mu_cma_shift,
    input logic [4:0] i_mu_dd_shift,
    input logic [3:0] i_block_shift,
    input logic [4:0] i_leak_shift,
    input logic       i_reseed,
    input logic       i_dd,            // mode in force
    input logic       i_freeze,

    // feedback and the stores read by its tag
    input  logic i_fb_valid,
    input  tag_t i_fb_tag,
    input  tag_t i_seed_tag,  // tag of the next input beat
    output logic o_rd_en,
    output logic o_dd,        // mode of the beat's errors, one clock after o_rd_en

    // error powers of the update lanes, three clocks after o_rd_en
    input logic [2*UPDATE_LANES-1:0][ESQ_W-1:0] i_err_sq,
    input logic [2*UPDATE_LANES-1:0][ESQ_W-1:0] i_mod_sq,

    // block sum, step and write of the taps
    output logic       o_acc_en,
    output logic       o_acc_first,
    output logic [4:0] o_shift,
    output logic       o_write,
    output logic [4:0] o_leak_shift,

    // block end to the checks, one clock after the write
    output logic        o_end_valid,
    output logic [15:0] o_end_err_power,
    output logic [15:0] o_end_mod_power,
    output logic        o_end_dd          // every beat of the block had DD errors
);

  localparam int ESUM_W = ESQ_W + 4;
  localparam int BLOCK_LOG = 4;
  localparam int EACC_W = ESUM_W + BLOCK_LOG;
  localparam int LANE_LOG = (UPDATE_LANES > 1) ? $clog2(UPDATE_LANES) : 0;
  // Longer blocks are cut to this length. With the step per beat fixed, the step per block
  // grows with the block, and past it the late update makes a clean link unstable.
  localparam logic [3:0] BLOCK_SHIFT_MAX = 4'(BLOCK_LOG);

  // FEEDBACK
  // Feedback of beats filtered before the last re-seed is skipped by waiting for the
  // tag of the first beat that entered after it.
  logic waiting_r;
  tag_t start_tag_r;

  assign o_rd_en = i_fb_valid && !i_reseed && (!waiting_r || i_fb_tag == start_tag_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r   <= 1'b1;
      start_tag_r <= '0;
    end else if (i_reseed) begin
      waiting_r   <= 1'b1;
      start_tag_r <= i_seed_tag;
    end else if (o_rd_en) begin
      waiting_r <= 1'b0;
    end
  end

  // GRADIENT PIPELINE
  logic v1_r, v2_r, v3_r, v4_r, v5_r;
  logic dd2_r, dd3_r, dd4_r, dd5_r;  // mode of each beat's errors

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v1_r <= 1'b0;
      v2_r <= 1'b0;
      v3_r <= 1'b0;
      v4_r <= 1'b0;
      v5_r <= 1'b0;
    end else begin
      v1_r <= o_rd_en;
      v2_r <= v1_r && !i_reseed;
      v3_r <= v2_r && !i_reseed;
      v4_r <= v3_r && !i_reseed;
      v5_r <= v4_r && !i_reseed;
    end
    o_dd  <= i_dd;
    dd2_r <= o_dd;
    dd3_r <= dd2_r;
    dd4_r <= dd3_r;
    dd5_r <= dd4_r;
  end

  // ERROR POWER SUMS
  logic signed [ESUM_W-1:0] err_sum;
  logic signed [ESUM_W-1:0] mod_sum;

  pdsp_adder_tree #(
      .N     (2 * UPDATE_LANES),
      .IN_W  (ESQ_W),
      .OUT_W (ESUM_W),
      .GROUP (4),
      .STAGES(2)
  ) u_mod_sum (
      .i_clk  (i_clk),
      .i_terms(i_mod_sq),
      .o_sum  (mod_sum)
  );

  pdsp_adder_tree #(
      .N     (2 * UPDATE_LANES),
      .IN_W  (ESQ_W),
      .OUT_W (ESUM_W),
      .GROUP (4),
      .STAGES(2)
  ) u_err_sum (
      .i_clk  (i_clk),
      .i_terms(i_err_sq),
      .o_sum  (err_sum)
  );

  // BLOCK
  logic [BLOCK_LOG-1:0] count_r;
  logic [3:0] block_shift_r;
  logic [3:0] block_shift;
  logic [3:0] block_shift_cfg;
  logic first;
  logic last;
  logic [EACC_W-1:0] err_acc_r;
  logic [EACC_W-1:0] mod_acc_r;
  logic block_dd_r;  // every beat of the block so far had DD errors

  assign first = (count_r == '0);
  assign block_shift_cfg = (i_block_shift > BLOCK_SHIFT_MAX) ? BLOCK_SHIFT_MAX : i_block_shift;
  assign block_shift = first ? block_shift_cfg : block_shift_r;
  assign last = ({1'b0, count_r} == (5'(1) << block_shift) - 5'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reseed) begin
      count_r <= '0;
    end else if (v5_r) begin
      count_r <= last ? '0 : count_r + BLOCK_LOG'(1);
    end
    if (v5_r && first) block_shift_r <= block_shift_cfg;
    if (v5_r) err_acc_r <= first ? EACC_W'(err_sum) : err_acc_r + EACC_W'(err_sum);
    if (v5_r) mod_acc_r <= first ? EACC_W'(mod_sum) : mod_acc_r + EACC_W'(mod_sum);
    if (v5_r) block_dd_r <= (first || block_dd_r) && dd5_r;
  end

  assign o_acc_en = v5_r;
  assign o_acc_first = first;

  // STEP
  logic last6_r;
  logic [3:0] shift6_r;
  logic [4:0] step_cma_r;
  logic [4:0] step_dd_r;
  logic [EACC_W-1:0] err_mean;
  logic [EACC_W-1:0] mod_mean;

  // G sums the block, so a shift that leaves out block_shift keeps the step per beat fixed.
  function automatic logic [4:0] step_of(input logic [4:0] mu);
    return (mu > 5'd7) ? mu - 5'd7 : 5'd0;
  endfunction

  // Both steps are registered a clock ahead, so that the configuration port and the mode
  // reach the wide shift of the taps through a 5-bit mux only.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last6_r <= 1'b0;
    else last6_r <= v5_r && last && !i_reseed;
    shift6_r   <= block_shift;
    step_cma_r <= step_of(i_mu_cma_shift);
    step_dd_r  <= step_of(i_mu_dd_shift);
  end

  assign o_shift  = i_dd ? step_dd_r : step_cma_r;
  assign err_mean = err_acc_r >> (5'(shift6_r) + 5'(LANE_LOG) + 5'd1);
  assign mod_mean = mod_acc_r >> (5'(shift6_r) + 5'(LANE_LOG) + 5'd1);

  // WRITE
  logic last7_r;
  logic dd7_r;
  logic [15:0] err_power7_r;
  logic [15:0] mod_power7_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last7_r <= 1'b0;
    else last7_r <= last6_r && !i_reseed;
    dd7_r <= block_dd_r;
    err_power7_r <= (err_mean > EACC_W'(16'hFFFF)) ? 16'hFFFF : 16'(err_mean);
    mod_power7_r <= (mod_mean > EACC_W'(16'hFFFF)) ? 16'hFFFF : 16'(mod_mean);
    o_leak_shift <= i_leak_shift;
  end

  assign o_write = last7_r && !i_freeze && !i_reseed;

  // BLOCK END
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_end_valid <= 1'b0;
    else o_end_valid <= last7_r && !i_reseed;
    o_end_err_power <= err_power7_r;
    o_end_dd <= dd7_r;
    o_end_mod_power <= mod_power7_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_after_seed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reseed |=> !v2_r);
`endif

endmodule
