// APB4 register file: shadowed configuration, live status, counters, interrupt and datapath reset.
module pdsp_csr
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter bit ENABLE_CDC = 1'b1,
    parameter bit ENABLE_MON = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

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

    // units
    output cfg_t               o_cfg,
    input  status_t            i_status,
    input  mon_status_t        i_mon,
    output logic               o_cap_arm,
    output logic               o_cap_read,
    output logic        [12:0] o_cap_addr,

    // datapath reset and truncation record
    output logic o_dp_rst_req,
    output logic o_unit_rst_n,
    input  logic i_egress_rst_done,
    output logic o_trunc_pending,
    input  logic i_trunc_taken
);

  // REGISTER OFFSETS
  localparam logic [PADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [PADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [PADDR_W-1:0] ADDR_BUILD = 12'h008;
  localparam logic [PADDR_W-1:0] ADDR_CTRL = 12'h010;
  localparam logic [PADDR_W-1:0] ADDR_STATE = 12'h014;
  localparam logic [PADDR_W-1:0] ADDR_IRQ_STATUS = 12'h020;
  localparam logic [PADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h024;

  localparam logic [PADDR_W-1:0] ADDR_ING_CTRL = 12'h100;
  localparam logic [PADDR_W-1:0] ADDR_ING_GAIN = 12'h104;
  localparam logic [PADDR_W-1:0] ADDR_ING_SKEW_X = 12'h108;
  localparam logic [PADDR_W-1:0] ADDR_ING_SKEW_Y = 12'h10C;
  localparam logic [PADDR_W-1:0] ADDR_ING_LOS = 12'h110;
  localparam logic [PADDR_W-1:0] ADDR_CDC = 12'h120;
  localparam logic [PADDR_W-1:0] ADDR_TR_LOOP = 12'h130;
  localparam logic [PADDR_W-1:0] ADDR_TR_LOCK = 12'h134;
  localparam logic [PADDR_W-1:0] ADDR_EQ_STEP = 12'h140;
  localparam logic [PADDR_W-1:0] ADDR_EQ_CMA = 12'h144;
  localparam logic [PADDR_W-1:0] ADDR_EQ_LIMIT = 12'h148;
  localparam logic [PADDR_W-1:0] ADDR_EQ_GUARD = 12'h14C;
  localparam logic [PADDR_W-1:0] ADDR_FOE_GAIN = 12'h150;
  localparam logic [PADDR_W-1:0] ADDR_FOE_THRESH = 12'h154;
  localparam logic [PADDR_W-1:0] ADDR_FOE_LOCK = 12'h158;
  localparam logic [PADDR_W-1:0] ADDR_FOE_FOLLOW = 12'h15C;
  localparam logic [PADDR_W-1:0] ADDR_UNWRAP = 12'h160;
  localparam logic [PADDR_W-1:0] ADDR_FRAME = 12'h170;
  localparam logic [PADDR_W-1:0] ADDR_FRAME_LOC = 12'h174;
  localparam logic [PADDR_W-1:0] ADDR_EGRESS = 12'h180;
  localparam logic [PADDR_W-1:0] ADDR_ACQ_CTRL = 12'h190;
  localparam logic [PADDR_W-1:0] ADDR_ACQ_SCAN_RANGE = 12'h194;
  localparam logic [PADDR_W-1:0] ADDR_ACQ_SCAN_STEP = 12'h198;
  localparam logic [PADDR_W-1:0] ADDR_ACQ_SETTLE = 12'h19C;
  localparam logic [PADDR_W-1:0] ADDR_ACQ_WATCHDOG = 12'h1A0;
  localparam logic [PADDR_W-1:0] ADDR_MON_CTRL = 12'h1B0;

  localparam logic [PADDR_W-1:0] ADDR_ING_STATUS = 12'h200;
  localparam logic [PADDR_W-1:0] ADDR_ING_POWER_X = 12'h204;
  localparam logic [PADDR_W-1:0] ADDR_ING_POWER_Y = 12'h208;
  localparam logic [PADDR_W-1:0] ADDR_CDC_STATUS = 12'h210;
  localparam logic [PADDR_W-1:0] ADDR_TR_STATUS = 12'h220;
  localparam logic [PADDR_W-1:0] ADDR_TR_RATIO = 12'h224;
  localparam logic [PADDR_W-1:0] ADDR_TR_METRIC = 12'h228;
  localparam logic [PADDR_W-1:0] ADDR_EQ_STATUS = 12'h230;
  localparam logic [PADDR_W-1:0] ADDR_EQ_POWER = 12'h234;
  localparam logic [PADDR_W-1:0] ADDR_FOE_STATUS = 12'h240;
  localparam logic [PADDR_W-1:0] ADDR_FOE_FREQ = 12'h244;
  localparam logic [PADDR_W-1:0] ADDR_UNWRAP_STATUS = 12'h250;
  localparam logic [PADDR_W-1:0] ADDR_FRAME_STATUS = 12'h260;
  localparam logic [PADDR_W-1:0] ADDR_FRAME_SKEW = 12'h264;
  localparam logic [PADDR_W-1:0] ADDR_EGRESS_STATUS = 12'h270;
  localparam logic [PADDR_W-1:0] ADDR_ACQ_STATUS = 12'h280;
  localparam logic [PADDR_W-1:0] ADDR_ACQ_SCAN_RESULT = 12'h284;

  localparam logic [PADDR_W-1:0] ADDR_CNT_BASE = 12'h300;

  localparam logic [PADDR_W-1:0] ADDR_MON_ERR_POWER = 12'h400;
  localparam logic [PADDR_W-1:0] ADDR_MON_SIG_POWER = 12'h404;
  localparam logic [PADDR_W-1:0] ADDR_MON_CD_NUM = 12'h408;
  localparam logic [PADDR_W-1:0] ADDR_MON_CD_DEN = 12'h40C;
  localparam logic [PADDR_W-1:0] ADDR_MON_DGD_NUM = 12'h410;
  localparam logic [PADDR_W-1:0] ADDR_MON_DGD_DEN = 12'h414;
  localparam logic [PADDR_W-1:0] ADDR_MON_SLIPS = 12'h418;
  localparam logic [PADDR_W-1:0] ADDR_MON_ERASED = 12'h41C;
  localparam logic [PADDR_W-1:0] ADDR_MON_CAP_STATUS = 12'h420;
  localparam logic [PADDR_W-1:0] ADDR_MON_CAP_ADDR = 12'h424;
  localparam logic [PADDR_W-1:0] ADDR_MON_CAP_DATA = 12'h428;

  // CONTROL BITS
  localparam int CTRL_COMMIT = 0;
  localparam int CTRL_SNAPSHOT = 1;
  localparam int CTRL_DP_RESET = 2;
  localparam int CTRL_CAP_ARM = 3;

  // INTERRUPT SOURCES
  localparam int IRQ_LOS_ON = 0;
  localparam int IRQ_LOS_OFF = 1;
  localparam int IRQ_EQ_DIVERGED = 2;
  localparam int IRQ_EQ_SINGULAR = 3;
  localparam int IRQ_FOE_LOCK_LOST = 4;
  localparam int IRQ_FOE_BOUND = 5;
  localparam int IRQ_FRAME_LOCK = 6;
  localparam int IRQ_FRAME_LOSS = 7;
  localparam int IRQ_SLIP = 8;
  localparam int IRQ_ERASED = 9;
  localparam int IRQ_OVERFLOW = 10;
  localparam int IRQ_CUT = 11;
  localparam int IRQ_ACQ_WATCHDOG = 12;
  localparam int IRQ_ACQ_TRACKING = 13;
  localparam int IRQ_CAP_DONE = 14;
  localparam int IRQ_W = 15;

  // COUNTERS
  localparam int CNT_OVERFLOW = 0;
  localparam int CNT_CUT = 1;
  localparam int CNT_EQ_DIVERGED = 2;
  localparam int CNT_EQ_SINGULAR = 3;
  localparam int CNT_FOE_LOCK_LOST = 4;
  localparam int CNT_FOE_BOUND = 5;
  localparam int CNT_FRAME_LOSS = 6;
  localparam int CNT_SLIP_X = 7;
  localparam int CNT_SLIP_Y = 8;
  localparam int CNT_ERASED_X = 9;
  localparam int CNT_ERASED_Y = 10;
  localparam int CNT_ACQ_WATCHDOG = 11;
  localparam int CNT_N = 12;
  localparam int CNT_W = 32;

  localparam int CAP_ADDR_W = 13;

  // CONFIGURATION RESET VALUES
  // The timing loop's proportional gain per block grows with the 32·LANES output samples
  // of a block, so its shift follows floor(log2(32·LANES)) to keep the loop the same.
  localparam int TR_BLOCK_LOG = $clog2(32 * LANES + 1) - 1;
  localparam int TR_KP_SHIFT = TR_BLOCK_LOG + 3;

  function automatic cfg_t cfg_reset();
    cfg_t value;
    value = '0;
    value.ingress.dc_shift = 4'd10;
    value.ingress.gain_target = 16'h1000;
    value.ingress.gain_shift = 4'd8;
    value.ingress.iq_shift = 4'd10;
    value.ingress.los_on = 16'd64;
    value.ingress.los_off = 16'd128;
    value.ingress.los_window = 4'd4;
    value.tr.kp_shift = 5'(TR_KP_SHIFT);
    value.tr.ki_shift = 5'd18;
    value.tr.metric_window = 5'd12;
    value.tr.lock_thresh = 16'd6554;
    value.eq.mu_cma_shift = 5'd8;
    value.eq.mu_dd_shift = 5'd9;
    value.eq.block_shift = 4'd1;
    value.eq.leak_shift = 5'd20;
    value.eq.cma_radius = 16'd8192;
    value.eq.tap_limit = 16'd16384;
    value.eq.err_limit = 16'd60000;
    value.eq.div_blocks = 4'd8;
    value.eq.sing_thresh = 16'd3277;
    value.eq.cma_blocks = 4'd8;
    value.foe.m = 4'd8;
    value.foe.m_fast = 4'd1;
    value.foe.fast_thresh = ANGLE_W'(64);
    value.foe.bound_updates = 8'd16;
    value.foe.lock_on = ANGLE_W'(52);
    value.foe.lock_off = ANGLE_W'(56);
    value.foe.step_thresh = ANGLE_W'(64);
    value.foe.follow_level = '0;
    value.unwrap.snr_shift = 4'd8;
    value.unwrap.llr_target = LLR_W'(64);
    value.frame.hdr_thresh = 8'd96;
    value.frame.miss_limit = 4'd3;
    value.frame.rel_thresh = rel_t'(40);
    value.frame.erase_half = 4'd4;
    value.frame.loc_margin = FRAME_LOC_MARGIN;
    value.egress.llr_shift = 3'd3;
    value.acq.settle = 16'd256;
    value.acq.watchdog = 20'd1_000_000;
    if (ENABLE_CDC) begin
      value.acq.scan_min = -disp_t'(20000);
      value.acq.scan_max = disp_t'(20000);
      value.acq.coarse_step = 16'd1000;
      value.acq.fine_step = 16'd100;
      value.cdc.recentre = 8'd13;
    end
    value.mon.accum_shift = 5'd10;
    return value;
  endfunction

  localparam cfg_t CFG_RESET = cfg_reset();

  // APB DECODE
  logic [PADDR_W-1:0] addr;
  logic access;
  logic mapped;
  logic wr_en;
  logic [PDATA_W-1:0] strobe_mask;
  logic [PDATA_W-1:0] rd_word;
  logic [PDATA_W-1:0] wr_word;

  assign addr   = {i_paddr[PADDR_W-1:2], 2'b00};
  assign access = i_rst_n && i_psel && i_penable;
  assign wr_en  = access && i_pwrite && mapped;

  always_comb begin
    for (int b = 0; b < 4; b++) strobe_mask[8*b+:8] = {8{i_pstrb[b]}};
  end

  assign wr_word = (rd_word & ~strobe_mask) | (i_pwdata & strobe_mask);

  // STATE
  cfg_t shadow_r, shadow_nxt;
  cfg_t active_r, active_nxt;
  logic commit_r, commit_nxt;
  logic snapshot_r, snapshot_nxt;
  logic dp_request_r, dp_request_nxt;
  logic dp_hold_r, dp_hold_nxt;
  logic cap_arm_r, cap_arm_nxt;
  logic cap_read_r, cap_read_nxt;
  logic [CAP_ADDR_W-1:0] cap_addr_r, cap_addr_nxt;
  logic [IRQ_W-1:0] irq_status_r, irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r, irq_enable_nxt;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_event;
  logic los_prev_r;
  logic tracking_prev_r;
  logic cap_done_prev_r;
  logic trunc_pending_r, trunc_pending_nxt;
  logic [CNT_N-1:0][CNT_W-1:0] count_r, count_nxt;
  logic [CNT_N-1:0][CNT_W-1:0] snap_r, snap_nxt;
  logic [CNT_N-1:0][1:0] count_inc;  // events per clock, two for frame decisions
  logic [$clog2(CNT_N)-1:0] cnt_index;
  logic cnt_mapped;

  // READ MUX
  assign cnt_index  = addr[2+:$clog2(CNT_N)];
  assign cnt_mapped = addr[PADDR_W-1:8] == ADDR_CNT_BASE[PADDR_W-1:8] && int'(addr[7:2]) < CNT_N;

  always_comb begin
    rd_word = '0;
    mapped  = 1'b1;
    unique case (addr)
      ADDR_ID: rd_word = BLOCK_ID;
      ADDR_VERSION: rd_word = BLOCK_VERSION;
      ADDR_BUILD: rd_word = {30'd0, ENABLE_MON, ENABLE_CDC};
      ADDR_CTRL: rd_word[CTRL_DP_RESET] = dp_hold_r;
      ADDR_STATE: rd_word[2:0] = {trunc_pending_r, i_egress_rst_done, dp_hold_r};
      ADDR_IRQ_STATUS: rd_word[IRQ_W-1:0] = irq_status_r;
      ADDR_IRQ_ENABLE: rd_word[IRQ_W-1:0] = irq_enable_r;

      ADDR_ING_CTRL: begin
        rd_word[3:0] = shadow_r.ingress.dc_shift;
        rd_word[7:4] = shadow_r.ingress.gain_shift;
        rd_word[11:8] = shadow_r.ingress.iq_shift;
        rd_word[15:12] = shadow_r.ingress.los_window;
        rd_word[16] = shadow_r.ingress.freeze;
      end
      ADDR_ING_GAIN:       rd_word[15:0] = shadow_r.ingress.gain_target;
      ADDR_ING_SKEW_X: begin
        rd_word[8:0]   = shadow_r.ingress.skew[0];
        rd_word[24:16] = shadow_r.ingress.skew[1];
      end
      ADDR_ING_SKEW_Y: begin
        rd_word[8:0]   = shadow_r.ingress.skew[2];
        rd_word[24:16] = shadow_r.ingress.skew[3];
      end
      ADDR_ING_LOS:        rd_word = {shadow_r.ingress.los_off, shadow_r.ingress.los_on};
      ADDR_CDC: begin
        rd_word[15:0] = shadow_r.cdc.disp;
        rd_word[16] = shadow_r.cdc.bypass;
        rd_word[24:17] = shadow_r.cdc.recentre;
      end
      ADDR_TR_LOOP: begin
        rd_word[4:0]   = shadow_r.tr.kp_shift;
        rd_word[12:8]  = shadow_r.tr.ki_shift;
        rd_word[20:16] = shadow_r.tr.metric_window;
      end
      ADDR_TR_LOCK:        rd_word[15:0] = shadow_r.tr.lock_thresh;
      ADDR_EQ_STEP: begin
        rd_word[4:0]   = shadow_r.eq.mu_cma_shift;
        rd_word[12:8]  = shadow_r.eq.mu_dd_shift;
        rd_word[19:16] = shadow_r.eq.block_shift;
        rd_word[28:24] = shadow_r.eq.leak_shift;
      end
      ADDR_EQ_CMA: begin
        rd_word[15:0]  = shadow_r.eq.cma_radius;
        rd_word[19:16] = shadow_r.eq.cma_blocks;
      end
      ADDR_EQ_LIMIT:       rd_word = {shadow_r.eq.err_limit, shadow_r.eq.tap_limit};
      ADDR_EQ_GUARD: begin
        rd_word[3:0]   = shadow_r.eq.div_blocks;
        rd_word[31:16] = shadow_r.eq.sing_thresh;
      end
      ADDR_FOE_GAIN: begin
        rd_word[3:0]   = shadow_r.foe.m;
        rd_word[11:8]  = shadow_r.foe.m_fast;
        rd_word[23:16] = shadow_r.foe.bound_updates;
        rd_word[24]    = shadow_r.foe.aposteriori;
      end
      ADDR_FOE_THRESH: begin
        rd_word[ANGLE_W-1:0] = shadow_r.foe.fast_thresh;
        rd_word[16+:ANGLE_W] = shadow_r.foe.step_thresh;
      end
      ADDR_FOE_LOCK: begin
        rd_word[ANGLE_W-1:0] = shadow_r.foe.lock_on;
        rd_word[16+:ANGLE_W] = shadow_r.foe.lock_off;
      end
      ADDR_FOE_FOLLOW:     rd_word[ANGLE_W-1:0] = shadow_r.foe.follow_level;
      ADDR_UNWRAP: begin
        rd_word[3:0]  = shadow_r.unwrap.snr_shift;
        rd_word[15:8] = shadow_r.unwrap.llr_target;
      end
      ADDR_FRAME: begin
        rd_word[7:0]   = shadow_r.frame.hdr_thresh;
        rd_word[11:8]  = shadow_r.frame.miss_limit;
        rd_word[23:16] = shadow_r.frame.rel_thresh;
        rd_word[27:24] = shadow_r.frame.erase_half;
      end
      ADDR_FRAME_LOC:      rd_word[7:0] = shadow_r.frame.loc_margin;
      ADDR_EGRESS:         rd_word[2:0] = shadow_r.egress.llr_shift;
      ADDR_ACQ_CTRL: begin
        rd_word[0]    = shadow_r.acq.skip_scan;
        rd_word[14:8] = shadow_r.acq.hold;
      end
      ADDR_ACQ_SCAN_RANGE: rd_word = {shadow_r.acq.scan_max, shadow_r.acq.scan_min};
      ADDR_ACQ_SCAN_STEP:  rd_word = {shadow_r.acq.fine_step, shadow_r.acq.coarse_step};
      ADDR_ACQ_SETTLE:     rd_word[15:0] = shadow_r.acq.settle;
      ADDR_ACQ_WATCHDOG:   rd_word[19:0] = shadow_r.acq.watchdog;
      ADDR_MON_CTRL: begin
        rd_word[1:0]   = shadow_r.mon.tap_point;
        rd_word[9:8]   = shadow_r.mon.trigger;
        rd_word[20:16] = shadow_r.mon.accum_shift;
      end

      ADDR_ING_STATUS: rd_word[0] = i_status.ingress.los;
      ADDR_ING_POWER_X: rd_word = {i_status.ingress.power[1], i_status.ingress.power[0]};
      ADDR_ING_POWER_Y: rd_word = {i_status.ingress.power[3], i_status.ingress.power[2]};
      ADDR_CDC_STATUS: begin
        rd_word[15:0] = i_status.cdc.active_disp;
        rd_word[16]   = i_status.cdc.swap;
      end
      ADDR_TR_STATUS: rd_word[1:0] = {i_status.tr.metric_valid, i_status.tr.lock};
      ADDR_TR_RATIO: rd_word = PDATA_W'($signed(i_status.tr.ratio_offset));
      ADDR_TR_METRIC: rd_word = i_status.tr.metric;
      ADDR_EQ_STATUS:
      rd_word[3:0] = {
        i_status.eq.singular, i_status.eq.diverged, i_status.eq.converged, i_status.eq.dd
      };
      ADDR_EQ_POWER: rd_word = {i_status.eq.err_power, i_status.eq.tap_energy};
      ADDR_FOE_STATUS:
      rd_word[2:0] = {i_status.foe.bound_restart, i_status.foe.lock_lost, i_status.foe.lock};
      ADDR_FOE_FREQ: rd_word = PDATA_W'($signed(i_status.foe.freq));
      ADDR_UNWRAP_STATUS: rd_word[15:0] = i_status.unwrap.snr_scale;
      ADDR_FRAME_STATUS: begin
        rd_word[0] = i_status.frame.lock;
        rd_word[1] = i_status.frame.lock_found;
        rd_word[2] = i_status.frame.lock_lost;
        rd_word[3] = i_status.frame.swapped;
        rd_word[4] = i_status.frame.pol_same;
        rd_word[9:8] = {|i_status.frame.slip[1], |i_status.frame.slip[0]};
        rd_word[13:12] = {|i_status.frame.erased[1], |i_status.frame.erased[0]};
        rd_word[17:16] = i_status.frame.rotation[0];
        rd_word[19:18] = i_status.frame.rotation[1];
      end
      ADDR_FRAME_SKEW: begin
        rd_word[7:0]  = 8'($signed(i_status.frame.skew[0]));
        rd_word[31:8] = 24'($signed(i_status.frame.skew[1]));
      end
      ADDR_EGRESS_STATUS:
      rd_word[2:0] = {i_status.egress.sf_start, i_status.egress.cut, i_status.egress.overflow};
      ADDR_ACQ_STATUS: begin
        rd_word[2:0] = i_status.acq.stage;
        rd_word[4]   = i_status.acq.tracking;
        rd_word[5]   = i_status.acq.watchdog;
        rd_word[6]   = i_status.acq.restart;
      end
      ADDR_ACQ_SCAN_RESULT: rd_word = PDATA_W'($signed(i_status.acq.scan_result));

      ADDR_MON_ERR_POWER: rd_word = i_mon.err_power;
      ADDR_MON_SIG_POWER: rd_word = i_mon.sig_power;
      ADDR_MON_CD_NUM: rd_word = i_mon.cd_num;
      ADDR_MON_CD_DEN: rd_word = i_mon.cd_den;
      ADDR_MON_DGD_NUM: rd_word = i_mon.dgd_num;
      ADDR_MON_DGD_DEN: rd_word = i_mon.dgd_den;
      ADDR_MON_SLIPS: rd_word = {i_mon.slips[1], i_mon.slips[0]};
      ADDR_MON_ERASED: rd_word = i_mon.erased;
      ADDR_MON_CAP_STATUS: rd_word[0] = i_mon.cap_done;
      ADDR_MON_CAP_ADDR: rd_word[CAP_ADDR_W-1:0] = cap_addr_r;
      ADDR_MON_CAP_DATA: rd_word = i_mon.cap_data;

      default: begin
        if (cnt_mapped) rd_word = snap_r[cnt_index];
        else mapped = 1'b0;
      end
    endcase

    // Removed units read as zero at every one of their addresses.
    if (!ENABLE_CDC && (addr == ADDR_CDC || addr == ADDR_ACQ_SCAN_RANGE ||
                        addr == ADDR_ACQ_SCAN_STEP || addr == ADDR_CDC_STATUS ||
                        addr == ADDR_ACQ_SCAN_RESULT))
      rd_word = '0;
    if (!ENABLE_MON && (addr == ADDR_MON_CTRL || addr >= ADDR_MON_ERR_POWER)) rd_word = '0;
  end

  assign o_pready  = i_rst_n;
  assign o_pslverr = access && !mapped;
  assign o_prdata  = (access && !i_pwrite && mapped) ? rd_word : '0;

  // CONFIGURATION WRITES
  always_comb begin
    shadow_nxt = shadow_r;
    if (wr_en) begin
      unique case (addr)
        ADDR_ING_CTRL: begin
          shadow_nxt.ingress.dc_shift = wr_word[3:0];
          shadow_nxt.ingress.gain_shift = wr_word[7:4];
          shadow_nxt.ingress.iq_shift = wr_word[11:8];
          shadow_nxt.ingress.los_window = wr_word[15:12];
          shadow_nxt.ingress.freeze = wr_word[16];
        end
        ADDR_ING_GAIN: shadow_nxt.ingress.gain_target = wr_word[15:0];
        ADDR_ING_SKEW_X: begin
          shadow_nxt.ingress.skew[0] = wr_word[8:0];
          shadow_nxt.ingress.skew[1] = wr_word[24:16];
        end
        ADDR_ING_SKEW_Y: begin
          shadow_nxt.ingress.skew[2] = wr_word[8:0];
          shadow_nxt.ingress.skew[3] = wr_word[24:16];
        end
        ADDR_ING_LOS: begin
          shadow_nxt.ingress.los_on  = wr_word[15:0];
          shadow_nxt.ingress.los_off = wr_word[31:16];
        end
        ADDR_CDC: begin
          if (ENABLE_CDC) begin
            shadow_nxt.cdc.disp = wr_word[15:0];
            shadow_nxt.cdc.bypass = wr_word[16];
            shadow_nxt.cdc.recentre = wr_word[24:17];
          end
        end
        ADDR_TR_LOOP: begin
          shadow_nxt.tr.kp_shift = wr_word[4:0];
          shadow_nxt.tr.ki_shift = wr_word[12:8];
          shadow_nxt.tr.metric_window = wr_word[20:16];
        end
        ADDR_TR_LOCK: shadow_nxt.tr.lock_thresh = wr_word[15:0];
        ADDR_EQ_STEP: begin
          shadow_nxt.eq.mu_cma_shift = wr_word[4:0];
          shadow_nxt.eq.mu_dd_shift  = wr_word[12:8];
          shadow_nxt.eq.block_shift  = wr_word[19:16];
          shadow_nxt.eq.leak_shift   = wr_word[28:24];
        end
        ADDR_EQ_CMA: begin
          shadow_nxt.eq.cma_radius = wr_word[15:0];
          shadow_nxt.eq.cma_blocks = wr_word[19:16];
        end
        ADDR_EQ_LIMIT: begin
          shadow_nxt.eq.tap_limit = wr_word[15:0];
          shadow_nxt.eq.err_limit = wr_word[31:16];
        end
        ADDR_EQ_GUARD: begin
          shadow_nxt.eq.div_blocks  = wr_word[3:0];
          shadow_nxt.eq.sing_thresh = wr_word[31:16];
        end
        ADDR_FOE_GAIN: begin
          shadow_nxt.foe.m = wr_word[3:0];
          shadow_nxt.foe.m_fast = wr_word[11:8];
          shadow_nxt.foe.bound_updates = wr_word[23:16];
          shadow_nxt.foe.aposteriori = wr_word[24];
        end
        ADDR_FOE_THRESH: begin
          shadow_nxt.foe.fast_thresh = wr_word[ANGLE_W-1:0];
          shadow_nxt.foe.step_thresh = wr_word[16+:ANGLE_W];
        end
        ADDR_FOE_LOCK: begin
          shadow_nxt.foe.lock_on  = wr_word[ANGLE_W-1:0];
          shadow_nxt.foe.lock_off = wr_word[16+:ANGLE_W];
        end
        ADDR_FOE_FOLLOW: shadow_nxt.foe.follow_level = wr_word[ANGLE_W-1:0];
        ADDR_UNWRAP: begin
          shadow_nxt.unwrap.snr_shift  = wr_word[3:0];
          shadow_nxt.unwrap.llr_target = wr_word[15:8];
        end
        ADDR_FRAME: begin
          shadow_nxt.frame.hdr_thresh = wr_word[7:0];
          shadow_nxt.frame.miss_limit = wr_word[11:8];
          shadow_nxt.frame.rel_thresh = wr_word[23:16];
          shadow_nxt.frame.erase_half = wr_word[27:24];
        end
        ADDR_FRAME_LOC: shadow_nxt.frame.loc_margin = wr_word[7:0];
        ADDR_EGRESS: shadow_nxt.egress.llr_shift = wr_word[2:0];
        ADDR_ACQ_CTRL: begin
          shadow_nxt.acq.skip_scan = wr_word[0];
          shadow_nxt.acq.hold = wr_word[14:8];
        end
        ADDR_ACQ_SCAN_RANGE: begin
          if (ENABLE_CDC) begin
            shadow_nxt.acq.scan_min = wr_word[15:0];
            shadow_nxt.acq.scan_max = wr_word[31:16];
          end
        end
        ADDR_ACQ_SCAN_STEP: begin
          if (ENABLE_CDC) begin
            shadow_nxt.acq.coarse_step = wr_word[15:0];
            shadow_nxt.acq.fine_step   = wr_word[31:16];
          end
        end
        ADDR_ACQ_SETTLE: shadow_nxt.acq.settle = wr_word[15:0];
        ADDR_ACQ_WATCHDOG: shadow_nxt.acq.watchdog = wr_word[19:0];
        ADDR_MON_CTRL: begin
          if (ENABLE_MON) begin
            shadow_nxt.mon.tap_point = wr_word[1:0];
            shadow_nxt.mon.trigger = wr_word[9:8];
            shadow_nxt.mon.accum_shift = wr_word[20:16];
          end
        end
        default: ;
      endcase
    end
  end

  assign active_nxt = commit_r ? shadow_r : active_r;

  // CONTROL WRITES
  logic ctrl_wr;
  logic irq_status_wr;
  logic irq_enable_wr;
  logic cap_addr_wr;

  assign ctrl_wr = wr_en && addr == ADDR_CTRL && i_pstrb[0];
  assign irq_status_wr = wr_en && addr == ADDR_IRQ_STATUS;
  assign irq_enable_wr = wr_en && addr == ADDR_IRQ_ENABLE;
  assign cap_addr_wr = ENABLE_MON && wr_en && addr == ADDR_MON_CAP_ADDR && |i_pstrb[1:0];

  assign commit_nxt = ctrl_wr && i_pwdata[CTRL_COMMIT];
  assign snapshot_nxt = ctrl_wr && i_pwdata[CTRL_SNAPSHOT];
  assign cap_arm_nxt = ENABLE_MON && ctrl_wr && i_pwdata[CTRL_CAP_ARM];
  assign dp_request_nxt = ctrl_wr ? i_pwdata[CTRL_DP_RESET] : dp_request_r;
  assign cap_read_nxt = cap_addr_wr;
  assign cap_addr_nxt = cap_addr_wr ? wr_word[CAP_ADDR_W-1:0] : cap_addr_r;
  assign irq_clear = irq_status_wr ? i_pwdata[IRQ_W-1:0] & strobe_mask[IRQ_W-1:0] : '0;
  assign irq_enable_nxt = irq_enable_wr ? wr_word[IRQ_W-1:0] : irq_enable_r;

  // DATAPATH RESET
  // The hold ends only once software has released it and egress has been seen in its
  // own reset, because egress may still be waiting for the FEC to take a presented beat.
  assign dp_hold_nxt = dp_request_nxt || (dp_hold_r && !i_egress_rst_done);

  // TRUNCATION RECORD
  assign trunc_pending_nxt = i_status.egress.cut || i_status.egress.overflow ||
      (trunc_pending_r && !i_trunc_taken);

  // INTERRUPTS
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_LOS_ON] = i_status.ingress.los && !los_prev_r;
    irq_event[IRQ_LOS_OFF] = !i_status.ingress.los && los_prev_r;
    irq_event[IRQ_EQ_DIVERGED] = i_status.eq.diverged;
    irq_event[IRQ_EQ_SINGULAR] = i_status.eq.singular;
    irq_event[IRQ_FOE_LOCK_LOST] = i_status.foe.lock_lost;
    irq_event[IRQ_FOE_BOUND] = i_status.foe.bound_restart;
    irq_event[IRQ_FRAME_LOCK] = i_status.frame.lock_found;
    irq_event[IRQ_FRAME_LOSS] = i_status.frame.lock_lost;
    irq_event[IRQ_SLIP] = |i_status.frame.slip;
    irq_event[IRQ_ERASED] = |i_status.frame.erased;
    irq_event[IRQ_OVERFLOW] = i_status.egress.overflow;
    irq_event[IRQ_CUT] = i_status.egress.cut;
    irq_event[IRQ_ACQ_WATCHDOG] = i_status.acq.watchdog;
    irq_event[IRQ_ACQ_TRACKING] = i_status.acq.tracking && !tracking_prev_r;
    irq_event[IRQ_CAP_DONE] = ENABLE_MON && i_mon.cap_done && !cap_done_prev_r;
  end

  // A new event wins over a clear written in the same clock.
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;

  // EVENT COUNTERS
  always_comb begin
    count_inc = '0;
    count_inc[CNT_OVERFLOW] = 2'(i_status.egress.overflow);
    count_inc[CNT_CUT] = 2'(i_status.egress.cut);
    count_inc[CNT_EQ_DIVERGED] = 2'(i_status.eq.diverged);
    count_inc[CNT_EQ_SINGULAR] = 2'(i_status.eq.singular);
    count_inc[CNT_FOE_LOCK_LOST] = 2'(i_status.foe.lock_lost);
    count_inc[CNT_FOE_BOUND] = 2'(i_status.foe.bound_restart);
    count_inc[CNT_FRAME_LOSS] = 2'(i_status.frame.lock_lost);
    count_inc[CNT_SLIP_X] = i_status.frame.slip[0];
    count_inc[CNT_SLIP_Y] = i_status.frame.slip[1];
    count_inc[CNT_ERASED_X] = i_status.frame.erased[0];
    count_inc[CNT_ERASED_Y] = i_status.frame.erased[1];
    count_inc[CNT_ACQ_WATCHDOG] = 2'(i_status.acq.watchdog);
  end

  // A snapshot takes the count before this clock's event, and the event starts the next count.
  always_comb begin
    for (int i = 0; i < CNT_N; i++) begin
      logic [CNT_W:0] sum;
      sum = {1'b0, count_r[i]} + (CNT_W + 1)'(count_inc[i]);
      if (snapshot_r) begin
        snap_nxt[i]  = count_r[i];
        count_nxt[i] = CNT_W'(count_inc[i]);
      end else begin
        snap_nxt[i]  = snap_r[i];
        count_nxt[i] = sum[CNT_W] ? '1 : sum[CNT_W-1:0];
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= CFG_RESET;
      active_r <= CFG_RESET;
      commit_r <= 1'b0;
      snapshot_r <= 1'b0;
      dp_request_r <= 1'b0;
      dp_hold_r <= 1'b0;
      cap_arm_r <= 1'b0;
      cap_read_r <= 1'b0;
      cap_addr_r <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      los_prev_r <= 1'b0;
      tracking_prev_r <= 1'b0;
      cap_done_prev_r <= 1'b0;
      trunc_pending_r <= 1'b0;
      count_r <= '0;
      snap_r <= '0;
    end else begin
      shadow_r <= shadow_nxt;
      active_r <= active_nxt;
      commit_r <= commit_nxt;
      snapshot_r <= snapshot_nxt;
      dp_request_r <= dp_request_nxt;
      dp_hold_r <= dp_hold_nxt;
      cap_arm_r <= cap_arm_nxt;
      cap_read_r <= cap_read_nxt;
      cap_addr_r <= cap_addr_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      los_prev_r <= i_status.ingress.los;
      tracking_prev_r <= i_status.acq.tracking;
      cap_done_prev_r <= i_mon.cap_done;
      trunc_pending_r <= trunc_pending_nxt;
      count_r <= count_nxt;
      snap_r <= snap_nxt;
    end
  end

  // OUTPUTS
  assign o_cfg = active_r;
  assign o_irq = |(irq_status_r & irq_enable_r);
  assign o_cap_arm = cap_arm_r;
  assign o_cap_read = cap_read_r;
  assign o_cap_addr = cap_addr_r;
  assign o_dp_rst_req = dp_hold_r;
  assign o_unit_rst_n = i_rst_n && !dp_hold_r;
  assign o_trunc_pending = trunc_pending_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // APB master rules the slave relies on
  a_access_after_setup :
  assert property (i_psel && i_penable |-> $past(i_psel && !i_penable));
  a_access_stable :
  assert property (i_psel && i_penable |-> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));

  // slave side
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);
  a_no_wait :
  assert property (i_psel && i_penable |-> o_pready);
  a_error_in_access :
  assert property (o_pslverr |-> i_psel && i_penable);
  a_read_zero_outside :
  assert property (!(i_psel && i_penable && !i_pwrite) |-> o_prdata == '0);
  a_hold_until_done :
  assert property (dp_hold_r && !dp_hold_nxt |-> i_egress_rst_done && !dp_request_nxt);
  a_units_in_reset :
  assert property (dp_hold_r |-> !o_unit_rst_n);
  a_commit_pulse :
  assert property (commit_r |=> !commit_r);
`endif

endmodule
