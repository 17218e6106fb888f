// Dual-polarization QPSK coherent receiver, converters in, LLR stream out.
module pdsp_top
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter bit ENABLE_CDC = 1'b1,
    parameter bit ENABLE_MON = 1'b1,
    // The stall contract's worst case grows as lanes shrink (161 beats at one lane), and
    // 72 + 96 / LANES stays above it at every lane count.
    parameter int EGRESS_DEPTH = 72 + 96 / LANES > 80 ? 72 + 96 / LANES : 80,
    parameter int EQ_TAPS = 15,
    parameter int CDC_POINTS = 1024
) (
    input logic i_clk,
    input logic i_rst_n,

    // converters
    input logic [2*LANES-1:0][ADC_W-1:0] i_adc_xi,
    input logic [2*LANES-1:0][ADC_W-1:0] i_adc_xq,
    input logic [2*LANES-1:0][ADC_W-1:0] i_adc_yi,
    input logic [2*LANES-1:0][ADC_W-1:0] i_adc_yq,

    // APB4
    input  logic               i_psel,
    input  logic               i_penable,
    input  logic               i_pwrite,
    input  logic [PADDR_W-1:0] i_paddr,
    input  logic [PDATA_W-1:0] i_pwdata,
    input  logic [        3:0] i_pstrb,
    input  logic [        2:0] i_pprot,
    output logic [PDATA_W-1:0] o_prdata,
    output logic               o_pready,
    output logic               o_pslverr,
    output logic               o_irq,

    // AXI4-Stream to the FEC
    output logic                        o_tvalid,
    input  logic                        i_tready,
    output logic [  2*LANES*SLOT_W-1:0] o_tdata,
    output logic [2*LANES*SLOT_W/8-1:0] o_tkeep,
    output logic                        o_tlast,
    output logic [                 1:0] o_tuser
);

  // CONFIGURATION AND RESET
  cfg_t cfg;
  status_t status;
  mon_status_t mon_status;
  acq_ctrl_t acq_ctrl;
  logic unit_rst_n;
  logic dp_rst_req;
  logic egress_rst_done;
  logic trunc_pending;
  logic trunc_taken;
  logic cap_arm;
  logic cap_read;
  logic [12:0] cap_addr;

  pdsp_csr #(
      .LANES     (LANES),
      .ENABLE_CDC(ENABLE_CDC),
      .ENABLE_MON(ENABLE_MON)
  ) u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (i_pprot),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_irq            (o_irq),
      .o_cfg            (cfg),
      .i_status         (status),
      .i_mon            (mon_status),
      .o_cap_arm        (cap_arm),
      .o_cap_read       (cap_read),
      .o_cap_addr       (cap_addr),
      .o_dp_rst_req     (dp_rst_req),
      .o_unit_rst_n     (unit_rst_n),
      .i_egress_rst_done(egress_rst_done),
      .o_trunc_pending  (trunc_pending),
      .i_trunc_taken    (trunc_taken)
  );

  // INGRESS
  logic ingress_valid;
  sample_t [2*LANES-1:0] ingress_x;
  sample_t [2*LANES-1:0] ingress_y;

  pdsp_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .i_clk   (i_clk),
      .i_rst_n (unit_rst_n),
      .i_cfg   (cfg.ingress),
      .i_adc_xi(i_adc_xi),
      .i_adc_xq(i_adc_xq),
      .i_adc_yi(i_adc_yi),
      .i_adc_yq(i_adc_yq),
      .o_valid (ingress_valid),
      .o_x     (ingress_x),
      .o_y     (ingress_y),
      .o_status(status.ingress)
  );

  // CD COMPENSATION
  logic cdc_valid;
  sample_t [2*LANES-1:0] cdc_x;
  sample_t [2*LANES-1:0] cdc_y;
  move_t cdc_move;

  if (ENABLE_CDC) begin : g_cdc
    pdsp_cdc #(
        .LANES (LANES),
        .POINTS(CDC_POINTS)
    ) u_cdc (
        .i_clk          (i_clk),
        .i_rst_n        (unit_rst_n),
        .i_cfg          (cfg.cdc),
        .i_use_scan     (acq_ctrl.use_scan),
        .i_scan_disp    (acq_ctrl.scan_disp),
        .i_scan_mask    (acq_ctrl.scan_mask),
        .i_carrier_start(acq_ctrl.carrier_start),
        .i_valid        (ingress_valid),
        .i_x            (ingress_x),
        .i_y            (ingress_y),
        .o_valid        (cdc_valid),
        .o_x            (cdc_x),
        .o_y            (cdc_y),
        .o_move         (cdc_move),
        .o_status       (status.cdc)
    );
  end else begin : g_no_cdc
    assign cdc_valid = ingress_valid;
    assign cdc_x = ingress_x;
    assign cdc_y = ingress_y;
    assign cdc_move = '0;
    assign status.cdc = '0;
  end

  // TIMING RECOVERY
  logic tr_valid;
  sample_t [2*LANES-1:0] tr_x;
  sample_t [2*LANES-1:0] tr_y;
  move_t tr_move;

  pdsp_tr #(
      .LANES(LANES)
  ) u_tr (
      .i_clk    (i_clk),
      .i_rst_n  (unit_rst_n),
      .i_cfg    (cfg.tr),
      .i_restart(acq_ctrl.tr_restart),
      .i_hold   (acq_ctrl.tr_hold),
      .i_valid  (cdc_valid),
      .i_x      (cdc_x),
      .i_y      (cdc_y),
      .i_move   (cdc_move),
      .o_valid  (tr_valid),
      .o_x      (tr_x),
      .o_y      (tr_y),
      .o_move   (tr_move),
      .o_status (status.tr)
  );

  // EQUALIZER
  logic eq_valid;
  tag_t eq_tag;
  move_t eq_move;
  eq_sample_t [LANES-1:0] eq_x;
  eq_sample_t [LANES-1:0] eq_y;
  tap_t [3:0][EQ_TAPS-1:0] eq_taps;
  logic fb_valid;
  tag_t fb_tag;
  fb_sym_t [LANES-1:0] fb_x;
  fb_sym_t [LANES-1:0] fb_y;

  pdsp_eq #(
      .LANES(LANES),
      .TAPS (EQ_TAPS)
  ) u_eq (
      .i_clk     (i_clk),
      .i_rst_n   (unit_rst_n),
      .i_cfg     (cfg.eq),
      .i_restart (acq_ctrl.eq_restart),
      .i_dd      (acq_ctrl.eq_dd),
      .i_freeze  (acq_ctrl.eq_freeze),
      .i_pol_same(status.frame.pol_same),
      .i_valid   (tr_valid),
      .i_x       (tr_x),
      .i_y       (tr_y),
      .i_move    (tr_move),
      .o_valid   (eq_valid),
      .o_tag     (eq_tag),
      .o_move    (eq_move),
      .o_x       (eq_x),
      .o_y       (eq_y),
      .i_fb_valid(fb_valid),
      .i_fb_tag  (fb_tag),
      .i_fb_x    (fb_x),
      .i_fb_y    (fb_y),
      .o_taps    (eq_taps),
      .o_status  (status.eq)
  );

  // FREQUENCY ESTIMATION
  logic foe_valid;
  beat_side_t foe_side;
  polar_t [LANES-1:0] foe_x;
  polar_t [LANES-1:0] foe_y;

  pdsp_foe #(
      .LANES(LANES)
  ) u_foe (
      .i_clk     (i_clk),
      .i_rst_n   (unit_rst_n),
      .i_cfg     (cfg.foe),
      .i_restart (acq_ctrl.foe_restart),
      .i_valid   (eq_valid),
      .i_tag     (eq_tag),
      .i_move    (eq_move),
      .i_x       (eq_x),
      .i_y       (eq_y),
      .i_fb_valid(fb_valid),
      .i_fb_x    (fb_x),
      .i_fb_y    (fb_y),
      .o_valid   (foe_valid),
      .o_side    (foe_side),
      .o_x       (foe_x),
      .o_y       (foe_y),
      .o_status  (status.foe)
  );

  // CARRIER PHASE ESTIMATION
  logic cpe_valid;
  beat_side_t cpe_side;
  cpe_sym_t [LANES-1:0] cpe_x;
  cpe_sym_t [LANES-1:0] cpe_y;

  pdsp_cpe #(
      .LANES(LANES)
  ) u_cpe (
      .i_clk  (i_clk),
      .i_rst_n(unit_rst_n),
      .i_valid(foe_valid),
      .i_side (foe_side),
      .i_x    (foe_x),
      .i_y    (foe_y),
      .o_valid(cpe_valid),
      .o_side (cpe_side),
      .o_x    (cpe_x),
      .o_y    (cpe_y)
  );

  // UNWRAP AND DECISIONS
  logic unwrap_valid;
  beat_side_t unwrap_side;
  soft_sym_t [LANES-1:0] unwrap_x;
  soft_sym_t [LANES-1:0] unwrap_y;

  pdsp_unwrap #(
      .LANES(LANES)
  ) u_unwrap (
      .i_clk     (i_clk),
      .i_rst_n   (unit_rst_n),
      .i_cfg     (cfg.unwrap),
      .i_valid   (cpe_valid),
      .i_side    (cpe_side),
      .i_x       (cpe_x),
      .i_y       (cpe_y),
      .o_valid   (unwrap_valid),
      .o_side    (unwrap_side),
      .o_x       (unwrap_x),
      .o_y       (unwrap_y),
      .o_fb_valid(fb_valid),
      .o_fb_tag  (fb_tag),
      .o_fb_x    (fb_x),
      .o_fb_y    (fb_y),
      .o_status  (status.unwrap)
  );

  // FRAME
  logic frame_valid;
  sf_index_t frame_index;
  frame_sym_t [LANES-1:0] frame_x;
  frame_sym_t [LANES-1:0] frame_y;

  pdsp_frame #(
      .LANES(LANES)
  ) u_frame (
      .i_clk    (i_clk),
      .i_rst_n  (unit_rst_n),
      .i_cfg    (cfg.frame),
      .i_restart(acq_ctrl.frame_restart),
      .i_valid  (unwrap_valid),
      .i_side   (unwrap_side),
      .i_x      (unwrap_x),
      .i_y      (unwrap_y),
      .o_valid  (frame_valid),
      .o_index  (frame_index),
      .o_x      (frame_x),
      .o_y      (frame_y),
      .o_status (status.frame)
  );

  // EGRESS
  pdsp_egress #(
      .LANES(LANES),
      .DEPTH(EGRESS_DEPTH)
  ) u_egress (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dp_rst_req   (dp_rst_req),
      .o_dp_rst_done  (egress_rst_done),
      .i_cfg          (cfg.egress),
      .i_valid        (frame_valid),
      .i_index        (frame_index),
      .i_x            (frame_x),
      .i_y            (frame_y),
      .i_trunc_pending(trunc_pending),
      .o_trunc_taken  (trunc_taken),
      .o_tvalid       (o_tvalid),
      .i_tready       (i_tready),
      .o_tdata        (o_tdata),
      .o_tkeep        (o_tkeep),
      .o_tlast        (o_tlast),
      .o_tuser        (o_tuser),
      .o_status       (status.egress)
  );

  // SEQUENCER
  pdsp_acq #(
      .ENABLE_CDC(ENABLE_CDC)
  ) u_acq (
      .i_clk   (i_clk),
      .i_rst_n (unit_rst_n),
      .i_cfg   (cfg.acq),
      .i_status(status),
      .o_ctrl  (acq_ctrl),
      .o_status(status.acq)
  );

  // MONITOR
  if (ENABLE_MON) begin : g_mon
    pdsp_mon #(
        .LANES(LANES),
        .TAPS (EQ_TAPS)
    ) u_mon (
        .i_clk        (i_clk),
        .i_rst_n      (unit_rst_n),
        .i_cfg        (cfg.mon),
        .i_eq_valid   (eq_valid),
        .i_eq_x       (eq_x),
        .i_eq_y       (eq_y),
        .i_taps       (eq_taps),
        .i_cpe_valid  (cpe_valid),
        .i_cpe_x      (cpe_x),
        .i_cpe_y      (cpe_y),
        .i_soft_valid (unwrap_valid),
        .i_soft_x     (unwrap_x),
        .i_soft_y     (unwrap_y),
        .i_frame_valid(frame_valid),
        .i_frame_x    (frame_x),
        .i_frame_y    (frame_y),
        .i_status     (status),
        .i_cap_arm    (cap_arm),
        .i_cap_read   (cap_read),
        .i_cap_addr   (cap_addr),
        .o_status     (mon_status)
    );
  end else begin : g_no_mon
    assign mon_status = '0;
  end

endmodule
