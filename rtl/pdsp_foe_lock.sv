// Lock detector of pdsp_foe on the block sum of |delta|.
module pdsp_foe_lock
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter int ABS_W = 15
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [ANGLE_W-1:0] i_lock_on,
    input logic [ANGLE_W-1:0] i_lock_off,
    input logic i_restart,
    input logic i_bound_restart,

    input logic                          i_valid,
    input logic                          i_first,
    input logic                          i_last,
    input logic [2*LANES-1:0][ABS_W-1:0] i_abs,

    output logic o_lock,
    output logic o_lock_lost
);

  localparam int SYMBOLS = 2 * LANES;
  localparam int BEATS_PER_BLOCK = 16;
  localparam int TREE_STAGES = 3;
  localparam int BEAT_ABS_W = ABS_W + $clog2(SYMBOLS);
  localparam int ABS_SUM_W = ABS_W + 1 + $clog2(BEATS_PER_BLOCK * SYMBOLS);
  localparam int LIMIT_W = ABS_SUM_W + ANGLE_W;
  localparam int LOSS_BLOCKS = 8;  // blocks in a row above lock_off that lose the lock
  localparam int LOSS_COUNT_W = $clog2(LOSS_BLOCKS);

  logic any_restart;

  assign any_restart = i_restart || i_bound_restart;

  // BLOCK SUM
  logic [TREE_STAGES-1:0] valid_pipe;
  logic [TREE_STAGES-1:0] first_pipe;
  logic [TREE_STAGES-1:0] last_pipe;
  logic signed [SYMBOLS-1:0][ABS_W:0] terms;
  logic signed [BEAT_ABS_W:0] beat_abs;
  logic [ABS_SUM_W-1:0] block_abs_r;
  logic done_r;

  always_comb begin
    for (int s = 0; s < SYMBOLS; s++) terms[s] = {1'b0, i_abs[s]};
  end

  pdsp_adder_tree #(
      .N     (SYMBOLS),
      .IN_W  (ABS_W + 1),
      .OUT_W (BEAT_ABS_W + 1),
      .GROUP (9),
      .STAGES(TREE_STAGES)
  ) u_abs_tree (
      .i_clk  (i_clk),
      .i_terms(terms),
      .o_sum  (beat_abs)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe <= '0;
      done_r <= 1'b0;
    end else begin
      valid_pipe <= {valid_pipe[TREE_STAGES-2:0], i_valid};
      if (any_restart) valid_pipe <= '0;
      done_r <= valid_pipe[TREE_STAGES-1] && last_pipe[TREE_STAGES-1] && !any_restart;
    end
    first_pipe <= {first_pipe[TREE_STAGES-2:0], i_first};
    last_pipe  <= {last_pipe[TREE_STAGES-2:0], i_last};
    if (valid_pipe[TREE_STAGES-1]) begin
      if (first_pipe[TREE_STAGES-1]) block_abs_r <= ABS_SUM_W'(beat_abs);
      else block_abs_r <= block_abs_r + ABS_SUM_W'(beat_abs);
    end
  end

  // LOCK STATE
  // Lock is lost only after LOSS_BLOCKS blocks in a row above lock_off. An oscillator step
  // at high dispersion leaves the equalizer output unusable until its move, up to 64
  // beats, and a single block would take that burst for a lost carrier and restart foe.
  logic [LIMIT_W-1:0] lock_on_limit;
  logic [LIMIT_W-1:0] lock_off_limit;
  logic lock_r;
  logic lock_lost_r;
  logic [LOSS_COUNT_W-1:0] loss_count_r;  // blocks in a row above lock_off while locked

  assign lock_on_limit  = LIMIT_W'(i_lock_on) * LIMIT_W'(2048 * LANES);
  assign lock_off_limit = LIMIT_W'(i_lock_off) * LIMIT_W'(2048 * LANES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r <= 1'b0;
      lock_lost_r <= 1'b0;
      loss_count_r <= '0;
    end else begin
      lock_lost_r <= 1'b0;
      if (i_restart) begin
        lock_r <= 1'b0;
        loss_count_r <= '0;
      end else if (i_bound_restart) begin
        lock_r <= 1'b0;
        lock_lost_r <= lock_r;
        loss_count_r <= '0;
      end else if (done_r) begin
        if (!lock_r && LIMIT_W'(block_abs_r) < lock_on_limit) lock_r <= 1'b1;
        if (!lock_r || LIMIT_W'(block_abs_r) <= lock_off_limit) begin
          loss_count_r <= '0;
        end else if (loss_count_r == LOSS_COUNT_W'(LOSS_BLOCKS - 1)) begin
          lock_r <= 1'b0;
          lock_lost_r <= 1'b1;
          loss_count_r <= '0;
        end else begin
          loss_count_r <= loss_count_r + 1'b1;
        end
      end
    end
  end

  assign o_lock = lock_r;
  assign o_lock_lost = lock_lost_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_loss_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !lock_r |-> loss_count_r == 0);
  a_lost_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_lost_r |-> !lock_r);
`endif

endmodule
