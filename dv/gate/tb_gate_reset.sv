// Reset from unknown state of the synthesized register file and stream netlists.
`timescale 1ps / 1ps

module tb_gate_reset;
  import pdsp_pkg::*;

  parameter int LANES = 4;
  parameter int RESET_CLOCKS = 4;
  parameter int CHECK_CLOCKS = 64;

  localparam int PERIOD = 2604;  // ps

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'bx;

  always #(PERIOD / 2) clk = ~clk;

  // APB4 AND UNIT STATUS
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [PADDR_W-1:0] paddr = '0;
  logic [PDATA_W-1:0] pwdata = '0;
  logic [PDATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  status_t status = 'x;
  mon_status_t mon = 'x;
  cfg_t cfg;
  logic cap_arm;
  logic cap_read;
  logic [12:0] cap_addr;
  logic dp_rst_req;
  logic unit_rst_n;
  logic egress_rst_done;
  logic trunc_pending;
  logic trunc_taken;

  // STREAM
  // Frame data stays unknown throughout, and its valid is unknown until the first reset edge.
  logic frame_valid = 1'bx;
  sf_index_t frame_index = 'x;
  frame_sym_t [LANES-1:0] frame_x = 'x;
  frame_sym_t [LANES-1:0] frame_y = 'x;
  logic tvalid;
  logic tready = 1'b1;
  logic [2*LANES*SLOT_W-1:0] tdata;
  logic [2*LANES*SLOT_W/8-1:0] tkeep;
  logic tlast;
  logic [1:0] tuser;
  egress_status_t egress_status;

  // NETLISTS, CONNECTED AS IN THE TOP
  pdsp_csr u_csr (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (4'hf),
      .i_pprot          (3'd0),
      .o_prdata         (prdata),
      .o_pready         (pready),
      .o_pslverr        (pslverr),
      .o_irq            (irq),
      .o_cfg            (cfg),
      .i_status         (status),
      .i_mon            (mon),
      .o_cap_arm        (cap_arm),
      .o_cap_read       (cap_read),
      .o_cap_addr       (cap_addr),
      .o_dp_rst_req     (dp_rst_req),
      .o_unit_rst_n     (unit_rst_n),
      .i_egress_rst_done(egress_rst_done),
      .o_trunc_pending  (trunc_pending),
      .i_trunc_taken    (trunc_taken)
  );

  pdsp_egress u_egress (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_dp_rst_req   (dp_rst_req),
      .o_dp_rst_done  (egress_rst_done),
      .i_cfg          (cfg.egress),
      .i_valid        (frame_valid),
      .i_index        (frame_index),
      .i_x            (frame_x),
      .i_y            (frame_y),
      .i_trunc_pending(trunc_pending),
      .o_trunc_taken  (trunc_taken),
      .o_tvalid       (tvalid),
      .i_tready       (tready),
      .o_tdata        (tdata),
      .o_tkeep        (tkeep),
      .o_tlast        (tlast),
      .o_tuser        (tuser),
      .o_status       (egress_status)
  );

  // CONTROL OUTPUTS
  logic [6:0] control;
  int unknown_clocks = 0;

  assign control = {tvalid, tuser, tlast, pready, pslverr, irq};

  // STIMULUS AND CHECK
  // The units around the two netlists come out of reset at the first reset edge, so their
  // valid and status turn known there.
  initial begin
    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    frame_valid = 1'b0;
    status = '0;
    mon = '0;
    repeat (RESET_CLOCKS - 1) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    repeat (CHECK_CLOCKS) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        unknown_clocks++;
        $display("unknown control outputs %b (tvalid, tuser, tlast, pready, pslverr, irq)",
                 control);
      end
    end

    // One read of the identity register shows the APB path alive.
    psel  = 1'b1;
    paddr = '0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    for (int wait_clocks = 0; wait_clocks < 16 && pready !== 1'b1; wait_clocks++) @(negedge clk);
    if (prdata !== BLOCK_ID) begin
      $display("identity read %h, expected %h", prdata, BLOCK_ID);
      unknown_clocks++;
    end
    if ($isunknown(control)) unknown_clocks++;
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);

    if (unknown_clocks == 0) $display("gate reset check passed");
    else $display("gate reset check FAILED (%0d faults)", unknown_clocks);
    $finish;
  end

endmodule
