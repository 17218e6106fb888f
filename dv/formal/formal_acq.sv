// Sequencer with any unit status and fixed limits.
module formal_acq
  import pdsp_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input acq_cfg_t i_cfg,
    input status_t  i_status
);

  acq_ctrl_t   o_ctrl;
  acq_status_t o_status;

  pdsp_acq u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cfg   (i_cfg),
      .i_status(i_status),
      .o_ctrl  (o_ctrl),
      .o_status(o_status)
  );

  // START IN RESET
  logic started_r = 1'b0;
  acq_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    cfg_r <= i_cfg;
  end

  // The limits are held, and kept small so that the proof stays short.
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) assume (i_cfg == cfg_r);
    assume (i_cfg.watchdog < 20'd16);
    assume (i_cfg.settle < 16'd16);
  end

endmodule
