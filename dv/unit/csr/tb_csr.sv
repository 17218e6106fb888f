// Unit testbench of pdsp_csr against a register model written from the register map.
module tb_csr
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter bit ENABLE_CDC = 1'b1,
    parameter bit ENABLE_MON = 1'b1
);

  `include "csr_regs.svh"

  localparam int WATCHDOG_CLOCKS = 400_000;
  localparam int RANDOM_ACCESSES = 6000;
  localparam int CNT_N = 12;

  // DUT
  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  cfg_t cfg;
  status_t status = '0;
  mon_status_t mon = '0;
  logic cap_arm;
  logic cap_read;
  logic [12:0] cap_addr;
  logic dp_rst_req;
  logic unit_rst_n;
  logic egress_rst_done = 1'b0;
  logic trunc_pending;
  logic trunc_taken = 1'b0;

  pdsp_csr #(
      .LANES     (LANES),
      .ENABLE_CDC(ENABLE_CDC),
      .ENABLE_MON(ENABLE_MON)
  ) dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (psel),
      .i_penable        (penable),
      .i_pwrite         (pwrite),
      .i_paddr          (paddr),
      .i_pwdata         (pwdata),
      .i_pstrb          (pstrb),
      .i_pprot          (pprot),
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

  always #5 i_clk = ~i_clk;

  int errors = 0;
  int checks = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endfunction

  // REGISTER TABLE LOOKUP
  function automatic int find_reg(input logic [11:0] offset);
    for (int i = 0; i < REG_COUNT; i++) if (reg_table(i).offset == offset) return i;
    return -1;
  endfunction

  function automatic bit option_off(input int index);
    reg_desc_t desc = reg_table(index);
    return (desc.option == 1 && !ENABLE_CDC) || (desc.option == 2 && !ENABLE_MON);
  endfunction

  // MODEL STATE
  bit [31:0] shadow_word[REG_COUNT];
  bit [31:0] active_word[REG_COUNT];
  bit commit_pending, snapshot_pending, cap_arm_pending, cap_read_pending;
  bit [12:0] cap_addr_model;
  bit dp_request, dp_hold;
  bit [14:0] irq_status_model, irq_enable_model;
  bit los_prev, tracking_prev, cap_done_prev;
  bit trunc_model;
  bit [31:0] count_model[CNT_N];
  bit [31:0] snap_model[CNT_N];

  // TR_LOOP.KP_SHIFT resets to floor(log2(32·LANES)) + 3
  function automatic bit [31:0] kp_shift_reset();
    int shift = 3;
    for (int size = 32 * LANES; size > 1; size = size / 2) shift++;
    return 32'(shift);
  endfunction

  function automatic bit [31:0] reset_word(input int index);
    reg_desc_t desc = reg_table(index);
    if (option_off(index)) return '0;
    if (desc.name == "TR_LOOP") return (desc.reset_value & desc.rw_mask) | kp_shift_reset();
    return desc.reset_value & desc.rw_mask;
  endfunction

  task automatic model_reset();
    for (int i = 0; i < REG_COUNT; i++) begin
      shadow_word[i] = reset_word(i);
      active_word[i] = reset_word(i);
    end
    commit_pending = 0;
    snapshot_pending = 0;
    cap_arm_pending = 0;
    cap_read_pending = 0;
    cap_addr_model = 0;
    dp_request = 0;
    dp_hold = 0;
    irq_status_model = 0;
    irq_enable_model = 0;
    los_prev = 0;
    tracking_prev = 0;
    cap_done_prev = 0;
    trunc_model = 0;
    for (int i = 0; i < CNT_N; i++) begin
      count_model[i] = 0;
      snap_model[i]  = 0;
    end
  endtask

  // Live status words, in the layout of the register map.
  function automatic bit [31:0] status_word(input logic [11:0] offset);
    bit [31:0] w = 0;
    case (offset)
      12'h200: w[0] = status.ingress.los;
      12'h204: w = {status.ingress.power[1], status.ingress.power[0]};
      12'h208: w = {status.ingress.power[3], status.ingress.power[2]};
      12'h210: w = {15'd0, status.cdc.swap, status.cdc.active_disp};
      12'h220: w = {30'd0, status.tr.metric_valid, status.tr.lock};
      12'h224: w = {{8{status.tr.ratio_offset[23]}}, status.tr.ratio_offset};
      12'h228: w = status.tr.metric;
      12'h230:
      w = {28'd0, status.eq.singular, status.eq.diverged, status.eq.converged, status.eq.dd};
      12'h234: w = {status.eq.err_power, status.eq.tap_energy};
      12'h240: w = {29'd0, status.foe.bound_restart, status.foe.lock_lost, status.foe.lock};
      12'h244: w = {{16{status.foe.freq[15]}}, status.foe.freq};
      12'h250: w = {16'd0, status.unwrap.snr_scale};
      12'h260: begin
        w[0] = status.frame.lock;
        w[1] = status.frame.lock_found;
        w[2] = status.frame.lock_lost;
        w[3] = status.frame.swapped;
        w[4] = status.frame.pol_same;
        w[9:8] = {|status.frame.slip[1], |status.frame.slip[0]};
        w[13:12] = {|status.frame.erased[1], |status.frame.erased[0]};
        w[17:16] = status.frame.rotation[0];
        w[19:18] = status.frame.rotation[1];
      end
      12'h264: begin
        w[7:0]  = {{3{status.frame.skew[0][4]}}, status.frame.skew[0]};
        w[31:8] = {{19{status.frame.skew[1][4]}}, status.frame.skew[1]};
      end
      12'h270: w = {29'd0, status.egress.sf_start, status.egress.cut, status.egress.overflow};
      12'h280: begin
        w[2:0] = status.acq.stage;
        w[4]   = status.acq.tracking;
        w[5]   = status.acq.watchdog;
        w[6]   = status.acq.restart;
      end
      12'h284: w = {{16{status.acq.scan_result[15]}}, status.acq.scan_result};
      12'h400: w = mon.err_power;
      12'h404: w = mon.sig_power;
      12'h408: w = mon.cd_num;
      12'h40C: w = mon.cd_den;
      12'h410: w = mon.dgd_num;
      12'h414: w = mon.dgd_den;
      12'h418: w = {mon.slips[1], mon.slips[0]};
      12'h41C: w = mon.erased;
      12'h420: w = {31'd0, mon.cap_done};
      12'h428: w = mon.cap_data;
      default: w = 0;
    endcase
    return w;
  endfunction

  function automatic bit [31:0] expected_read(input logic [11:0] offset);
    int index = find_reg(offset);
    reg_desc_t desc;
    bit [31:0] w;
    if (index < 0) return 0;
    desc = reg_table(index);
    if (option_off(index)) return 0;
    case (desc.name)
      "ID": w = BLOCK_ID;
      "VERSION": w = BLOCK_VERSION;
      "BUILD": w = {30'd0, ENABLE_MON, ENABLE_CDC};
      "CTRL": w = {29'd0, dp_hold, 2'd0};
      "STATE": w = {29'd0, trunc_model, egress_rst_done, dp_hold};
      "IRQ_STATUS": w = {17'd0, irq_status_model};
      "IRQ_ENABLE": w = {17'd0, irq_enable_model};
      "MON_CAP_ADDR": w = {19'd0, cap_addr_model};
      default: begin
        if (offset >= 12'h300 && offset < 12'h330) w = snap_model[(offset-12'h300)/4];
        else if (desc.rw_mask != 0) w = shadow_word[index];
        else w = status_word(offset);
      end
    endcase
    return w;
  endfunction

  // Active configuration from the register words, field by field as the map gives it.
  function automatic bit [31:0] active_of(input logic [11:0] offset);
    return active_word[find_reg(offset)];
  endfunction

  function automatic cfg_t expected_cfg();
    cfg_t c = '0;
    bit [31:0] w;
    w = active_of(12'h100);
    c.ingress.dc_shift = w[3:0];
    c.ingress.gain_shift = w[7:4];
    c.ingress.iq_shift = w[11:8];
    c.ingress.los_window = w[15:12];
    c.ingress.freeze = w[16];
    c.ingress.gain_target = active_of(12'h104);
    w = active_of(12'h108);
    c.ingress.skew[0] = w[8:0];
    c.ingress.skew[1] = w[24:16];
    w = active_of(12'h10C);
    c.ingress.skew[2] = w[8:0];
    c.ingress.skew[3] = w[24:16];
    w = active_of(12'h110);
    c.ingress.los_on = w[15:0];
    c.ingress.los_off = w[31:16];
    w = active_of(12'h120);
    c.cdc.disp = w[15:0];
    c.cdc.bypass = w[16];
    c.cdc.recentre = w[24:17];
    w = active_of(12'h130);
    c.tr.kp_shift = w[4:0];
    c.tr.ki_shift = w[12:8];
    c.tr.metric_window = w[20:16];
    c.tr.lock_thresh = active_of(12'h134);
    w = active_of(12'h140);
    c.eq.mu_cma_shift = w[4:0];
    c.eq.mu_dd_shift = w[12:8];
    c.eq.block_shift = w[19:16];
    c.eq.leak_shift = w[28:24];
    w = active_of(12'h144);
    c.eq.cma_radius = w[15:0];
    c.eq.cma_blocks = w[19:16];
    w = active_of(12'h148);
    c.eq.tap_limit = w[15:0];
    c.eq.err_limit = w[31:16];
    w = active_of(12'h14C);
    c.eq.div_blocks = w[3:0];
    c.eq.sing_thresh = w[31:16];
    w = active_of(12'h150);
    c.foe.m = w[3:0];
    c.foe.m_fast = w[11:8];
    c.foe.bound_updates = w[23:16];
    c.foe.aposteriori = w[24];
    w = active_of(12'h154);
    c.foe.fast_thresh = w[9:0];
    c.foe.step_thresh = w[25:16];
    w = active_of(12'h158);
    c.foe.lock_on = w[9:0];
    c.foe.lock_off = w[25:16];
    w = active_of(12'h15C);
    c.foe.follow_level = w[9:0];
    w = active_of(12'h160);
    c.unwrap.snr_shift = w[3:0];
    c.unwrap.llr_target = w[15:8];
    w = active_of(12'h170);
    c.frame.hdr_thresh = w[7:0];
    c.frame.miss_limit = w[11:8];
    c.frame.rel_thresh = w[23:16];
    c.frame.erase_half = w[27:24];
    w = active_of(12'h174);
    c.frame.loc_margin = w[7:0];
    c.egress.llr_shift = active_of(12'h180);
    w = active_of(12'h190);
    c.acq.skip_scan = w[0];
    c.acq.hold = w[14:8];
    w = active_of(12'h194);
    c.acq.scan_min = w[15:0];
    c.acq.scan_max = w[31:16];
    w = active_of(12'h198);
    c.acq.coarse_step = w[15:0];
    c.acq.fine_step = w[31:16];
    c.acq.settle = active_of(12'h19C);
    c.acq.watchdog = active_of(12'h1A0);
    // The monitor's configuration keeps its reset value when the monitor is absent.
    w = ENABLE_MON ? active_of(12'h1B0) : reg_table(find_reg(12'h1B0)).reset_value;
    c.mon.tap_point = w[1:0];
    c.mon.trigger = w[9:8];
    c.mon.accum_shift = w[20:16];
    return c;
  endfunction

  // MODEL CLOCK STEP
  // Called just before a rising edge with the inputs of that clock.
  task automatic model_step();
    bit access = i_rst_n && psel && penable;
    int index = access ? find_reg({paddr[11:2], 2'b00}) : -1;
    bit [31:0] smask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
    bit [31:0] merged;
    bit wr = access && pwrite && index >= 0;
    bit [14:0] events;
    int inc[CNT_N];
    bit next_request;
    bit [14:0] clear = 0;
    reg_desc_t desc;
    if (!i_rst_n) begin
      model_reset();
      return;
    end

    // events seen this clock
    events = 0;
    events[0] = status.ingress.los && !los_prev;
    events[1] = !status.ingress.los && los_prev;
    events[2] = status.eq.diverged;
    events[3] = status.eq.singular;
    events[4] = status.foe.lock_lost;
    events[5] = status.foe.bound_restart;
    events[6] = status.frame.lock_found;
    events[7] = status.frame.lock_lost;
    events[8] = |status.frame.slip;
    events[9] = |status.frame.erased;
    events[10] = status.egress.overflow;
    events[11] = status.egress.cut;
    events[12] = status.acq.watchdog;
    events[13] = status.acq.tracking && !tracking_prev;
    events[14] = ENABLE_MON && mon.cap_done && !cap_done_prev;
    inc = '{
        int'(status.egress.overflow),
        int'(status.egress.cut),
        int'(status.eq.diverged),
        int'(status.eq.singular),
        int'(status.foe.lock_lost),
        int'(status.foe.bound_restart),
        int'(status.frame.lock_lost),
        int'(status.frame.slip[0]),
        int'(status.frame.slip[1]),
        int'(status.frame.erased[0]),
        int'(status.frame.erased[1]),
        int'(status.acq.watchdog)
    };

    // commit and snapshot written in an earlier clock act now
    if (commit_pending) for (int i = 0; i < REG_COUNT; i++) active_word[i] = shadow_word[i];
    for (int i = 0; i < CNT_N; i++) begin
      if (snapshot_pending) begin
        snap_model[i]  = count_model[i];
        count_model[i] = inc[i];
      end else begin
        count_model[i] = (longint'(count_model[i]) + inc[i] > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF :
            count_model[i] + inc[i];
      end
    end
    commit_pending = 0;
    snapshot_pending = 0;
    cap_arm_pending = 0;
    cap_read_pending = 0;
    next_request = dp_request;

    if (wr && !option_off(index)) begin
      desc   = reg_table(index);
      merged = (expected_read({paddr[11:2], 2'b00}) & ~smask) | (pwdata & smask);
      if (desc.rw_mask != 0 && desc.name != "IRQ_ENABLE" && desc.name != "MON_CAP_ADDR")
        shadow_word[index] = merged & desc.rw_mask;
      case (desc.name)
        "CTRL":
        if (pstrb[0]) begin
          commit_pending = pwdata[0];
          snapshot_pending = pwdata[1];
          next_request = pwdata[2];
          cap_arm_pending = pwdata[3] && ENABLE_MON;
        end
        "IRQ_STATUS": clear = pwdata[14:0] & smask[14:0];
        "IRQ_ENABLE": irq_enable_model = merged[14:0];
        "MON_CAP_ADDR":
        if (|pstrb[1:0]) begin
          cap_addr_model   = merged[12:0];
          cap_read_pending = 1;
        end
        default: ;
      endcase
    end

    irq_status_model = (irq_status_model & ~clear) | events;
    dp_hold = next_request || (dp_hold && !egress_rst_done);
    dp_request = next_request;
    trunc_model = status.egress.cut || status.egress.overflow || (trunc_model && !trunc_taken);
    los_prev = status.ingress.los;
    tracking_prev = status.acq.tracking;
    cap_done_prev = mon.cap_done;
  endtask

  // Outputs that follow registers are compared every clock.
  always @(negedge i_clk) begin
    if (i_rst_n) begin
      check(cfg == expected_cfg(), $sformatf("o_cfg differs from the committed set at %0t", $time));
      check(irq == |(irq_status_model & irq_enable_model), $sformatf("o_irq at %0t", $time));
      check(dp_rst_req == dp_hold, $sformatf("o_dp_rst_req at %0t", $time));
      check(unit_rst_n == !dp_hold, $sformatf("o_unit_rst_n at %0t", $time));
      check(trunc_pending == trunc_model, $sformatf("o_trunc_pending at %0t", $time));
      check(cap_arm == cap_arm_pending, $sformatf("o_cap_arm at %0t", $time));
      check(cap_read == cap_read_pending, $sformatf("o_cap_read at %0t", $time));
      check(cap_addr == cap_addr_model, $sformatf("o_cap_addr at %0t", $time));
    end else begin
      check(!pready, "PREADY high during i_rst_n");
      check(!unit_rst_n, "o_unit_rst_n high during i_rst_n");
    end
  end

  // The model steps on the inputs as they stand just before each rising edge.
  always @(posedge i_clk) model_step();

  // APB MASTER
  // Every transfer has its setup clock, and the access phase is checked against the model.
  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data);
    int index = find_reg({address[11:2], 2'b00});
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    pprot = 3'($urandom);
    @(posedge i_clk);
    #1 penable = 1;
    @(negedge i_clk);
    read_data = prdata;
    check(pready, $sformatf("PREADY low in access phase to 0x%03x", address));
    check(pslverr == (index < 0), $sformatf("PSLVERR %0b at 0x%03x", pslverr, address));
    if (!write)
      check(prdata == expected_read({address[11:2], 2'b00}), $sformatf(
            "read 0x%03x: got %08x expected %08x",
            address,
            prdata,
            expected_read(
                {address[11:2], 2'b00}
            )
            ));
    else check(prdata == 0, "PRDATA nonzero during a write");
    @(posedge i_clk);
    #1 psel = 0;
    penable = 0;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    apb(1, address, data, 4'hF, unused);
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] data);
    apb(0, address, 0, 0, data);
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) @(posedge i_clk);
    #1;
  endtask

  task automatic randomize_status(input bit with_events);
    logic [$bits(status_t)-1:0] raw;
    logic [$bits(mon_status_t)-1:0] raw_mon;
    for (int i = 0; i < $bits(raw); i++) raw[i] = 1'($urandom);
    for (int i = 0; i < $bits(raw_mon); i++) raw_mon[i] = 1'($urandom);
    status = raw;
    mon = raw_mon;
    if (!with_events) begin
      status.ingress.los = los_prev;
      status.eq.diverged = 0;
      status.eq.singular = 0;
      status.foe.lock_lost = 0;
      status.foe.bound_restart = 0;
      status.frame.lock_found = 0;
      status.frame.lock_lost = 0;
      status.frame.slip = 0;
      status.frame.erased = 0;
      status.egress.overflow = 0;
      status.egress.cut = 0;
      status.acq.watchdog = 0;
      status.acq.tracking = tracking_prev;
      mon.cap_done = cap_done_prev;
    end
  endtask

  // TESTS
  logic [31:0] data;
  cfg_t cfg_before;
  int cfg_changes;

  task automatic test_reset_values();
    reg_desc_t desc;
    for (int i = 0; i < REG_COUNT; i++) begin
      desc = reg_table(i);
      read_reg(desc.offset[11:0], data);
      if (option_off(i)) check(data == 0, $sformatf("%s not zero with its unit absent", desc.name));
      else
        check((data & desc.reset_known) == (desc.reset_value & desc.reset_known), $sformatf(
              "%s reset value %08x", desc.name, data));
    end
    read_reg(12'h130, data);
    check(data[4:0] == kp_shift_reset(), $sformatf("TR_LOOP.KP_SHIFT resets to %0d at %0d lanes",
                                                     data[4:0], LANES));
    check(cfg == expected_cfg(), "o_cfg after reset");
    check(cfg.frame.loc_margin == FRAME_LOC_MARGIN, $sformatf(
          "FRAME_LOC.LOC_MARGIN drives %0d after reset", cfg.frame.loc_margin));
  endtask

  task automatic test_unmapped();
    logic [31:0] unused;
    for (int a = 0; a < 4096; a += 4) begin
      if (find_reg(12'(a)) < 0) begin
        apb(1, 12'(a), $urandom, 4'hF, unused);
        apb(0, 12'(a), 0, 0, unused);
      end
    end
  endtask

  task automatic test_access_types();
    reg_desc_t desc;
    logic [31:0] value;
    for (int i = 0; i < REG_COUNT; i++) begin
      desc = reg_table(i);
      if (desc.name == "CTRL" || desc.name == "IRQ_STATUS") continue;
      value = $urandom;
      write_reg(desc.offset[11:0], value);
      read_reg(desc.offset[11:0], data);
      // strobes: only the bytes with a strobe change
      apb(1, desc.offset[11:0], $urandom, 4'($urandom), data);
      read_reg(desc.offset[11:0], data);
      // a misaligned address reaches the same register
      read_reg(desc.offset[11:0] | 12'($urandom % 4), data);
    end
  endtask

  task automatic test_commit_atomic();
    logic [31:0] unused;
    cfg_t old_cfg;
    for (int i = 0; i < REG_COUNT; i++)
      if (reg_table(i).rw_mask != 0 && reg_table(i).offset >= 'h100 && reg_table(i).offset < 'h200)
        write_reg(12'(reg_table(i).offset), $urandom);
    old_cfg = cfg;
    check(cfg == expected_cfg(), "shadow writes reached o_cfg before the commit");
    cfg_changes = 0;
    fork
      begin
        write_reg(12'h010, 32'h1);
        idle(4);
      end
      begin
        cfg_t last = cfg;
        repeat (8) begin
          @(negedge i_clk);
          if (cfg != last) cfg_changes++;
          last = cfg;
        end
      end
    join
    check(cfg_changes == 1, $sformatf("commit changed o_cfg in %0d clocks", cfg_changes));
    check(cfg == expected_cfg(), "o_cfg after commit");
  endtask

  // An event and a clear of the same IRQ bit in the access phase: the event wins.
  task automatic test_w1c_race();
    logic [31:0] unused;
    status.eq.diverged = 1;
    #1;
    @(posedge i_clk);
    #1 status.eq.diverged = 0;
    idle(1);
    read_reg(12'h020, data);
    check(data[2], "EQ_DIVERGED not set by its event");
    // clear and new event in the same access phase
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = 12'h020;
    pwdata = 32'h4;
    pstrb = 4'hF;
    @(posedge i_clk);
    #1 penable = 1;
    status.eq.diverged = 1;
    @(posedge i_clk);
    #1 psel = 0;
    penable = 0;
    status.eq.diverged = 0;
    read_reg(12'h020, data);
    check(data[2], "W1C won against a new event in the same clock");
    write_reg(12'h020, 32'h4);
    read_reg(12'h020, data);
    check(!data[2], "W1C did not clear EQ_DIVERGED");
  endtask

  // An increment in the clock where the snapshot acts goes to the new count.
  task automatic test_snapshot_race();
    int count_before;
    repeat (5) begin
      status.frame.slip = 2'b01;
      @(posedge i_clk);
      #1 status.frame.slip = 2'b00;
      @(posedge i_clk);
      #1;
    end
    write_reg(12'h010, 32'h2);  // the snapshot acts in this clock
    read_reg(12'h31C, data);  // model compares
    count_before = data;
    status.frame.slip = 2'b01;  // increment in the snapshot clock
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = 12'h010;
    pwdata = 32'h2;
    pstrb = 4'h1;
    @(posedge i_clk);
    #1 penable = 1;
    status.frame.slip = 2'b00;
    @(posedge i_clk);
    #1 psel = 0;
    penable = 0;
    status.frame.slip = 2'b01;
    @(posedge i_clk);
    #1 status.frame.slip = 2'b00;
    read_reg(12'h31C, data);
    write_reg(12'h010, 32'h2);
    read_reg(12'h31C, data);
    check(data == 1, $sformatf("increment in the snapshot clock lost or doubled: %0d", data));
  endtask

  // Software releases early, egress reports its reset later.
  task automatic test_dp_reset_hold();
    egress_rst_done = 0;
    write_reg(12'h010, 32'h4);
    check(!unit_rst_n && dp_rst_req, "datapath reset not applied in the clock after the write");
    write_reg(12'h010, 32'h0);
    idle(5);
    read_reg(12'h010, data);
    check(data[2], "DP_RESET released before egress was done");
    read_reg(12'h014, data);
    check(data[0], "DP_HELD clear before egress was done");
    egress_rst_done = 1;
    @(posedge i_clk);
    #1;
    check(unit_rst_n && !dp_rst_req, "hold not released in the clock after egress reported");
    egress_rst_done = 0;
    read_reg(12'h010, data);
    check(!data[2], "DP_RESET still reads 1");
    // egress done first, software releases later
    write_reg(12'h010, 32'h4);
    idle(3);
    egress_rst_done = 1;
    idle(6);
    check(dp_rst_req, "hold released while software still requests it");
    // first access after the datapath reset ends
    write_reg(12'h010, 32'h0);
    egress_rst_done = 0;
    check(unit_rst_n, "units still in reset");
    read_reg(12'h024, data);
    // a DP_RESET write with its byte strobe off does nothing
    apb(1, 12'h010, 32'h4, 4'hE, data);
    check(!dp_rst_req, "DP_RESET acted without its strobe");
  endtask

  task automatic test_truncation();
    status.egress.cut = 1;
    @(posedge i_clk);
    #1 status.egress.cut = 0;
    read_reg(12'h014, data);
    check(data[2], "cut did not set TRUNC_PENDING");
    // set and taken in one clock: set wins
    status.egress.overflow = 1;
    trunc_taken = 1;
    @(posedge i_clk);
    #1 status.egress.overflow = 0;
    trunc_taken = 0;
    check(trunc_pending, "taken won against a new overflow");
    // survives the datapath reset
    write_reg(12'h010, 32'h4);
    egress_rst_done = 1;
    write_reg(12'h010, 32'h0);
    egress_rst_done = 0;
    idle(2);
    check(trunc_pending, "truncation record lost in the datapath reset");
    trunc_taken = 1;
    @(posedge i_clk);
    #1 trunc_taken = 0;
    check(!trunc_pending, "taken did not clear the record");
  endtask

  task automatic test_capture();
    write_reg(12'h424, 32'h1ABC);
    // cap_read was high in the clock after the access phase; the model checked it
    write_reg(12'h010, 32'h8);
    idle(2);
  endtask

  // An access phase in the first clock after i_rst_n rises.
  task automatic test_access_after_reset();
    i_rst_n = 0;
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = 12'h000;
    pstrb = 0;
    idle(3);
    @(negedge i_clk);
    check(!pready, "PREADY high during reset");
    @(posedge i_clk);
    #1 i_rst_n = 1;
    penable = 1;
    @(negedge i_clk);
    check(pready && !pslverr && prdata == BLOCK_ID, "first access after reset failed");
    @(posedge i_clk);
    #1 psel = 0;
    penable = 0;
    write_reg(12'h180, 32'h5);
    read_reg(12'h180, data);
  endtask

  // Signed status fields read back sign-extended over the bits the map gives them
  task automatic test_signed_status();
    int ratio[4] = '{-432600, 432600, -1, -8388608};
    int freq[3] = '{-1, -32768, 1234};
    int scan[3] = '{-18658, 19000, -1};
    int skew[4] = '{-16, -1, 15, 0};
    for (int i = 0; i < 4; i++) begin
      status.tr.ratio_offset = 24'(ratio[i]);
      read_reg(12'h224, data);
      check(data == 32'(ratio[i]), $sformatf("TR_RATIO of %0d reads 0x%08x", ratio[i], data));
    end
    for (int i = 0; i < 3; i++) begin
      status.foe.freq = 16'(freq[i]);
      read_reg(12'h244, data);
      check(data == 32'(freq[i]), $sformatf("FOE_FREQ of %0d reads 0x%08x", freq[i], data));
      status.acq.scan_result = 16'(scan[i]);
      read_reg(12'h284, data);
      check(data == (ENABLE_CDC ? 32'(scan[i]) : 32'd0),
            $sformatf("ACQ_SCAN_RESULT of %0d reads 0x%08x", scan[i], data));
    end
    for (int i = 0; i < 4; i++) begin
      status.frame.skew[0] = 5'(skew[i]);
      status.frame.skew[1] = 5'(skew[3-i]);
      read_reg(12'h264, data);
      check($signed(data[7:0]) == 8'(skew[i]) && $signed(data[31:8]) == 24'(skew[3-i]),
            $sformatf("FRAME_SKEW of %0d, %0d reads 0x%08x", skew[i], skew[3-i], data));
    end
    status = '0;
  endtask

  task automatic test_random();
    reg_desc_t desc;
    int index;
    logic [11:0] address;
    for (int n = 0; n < RANDOM_ACCESSES; n++) begin
      randomize_status($urandom % 4 == 0);
      egress_rst_done = ($urandom % 3 == 0);
      trunc_taken = ($urandom % 5 == 0);
      if ($urandom % 8 == 0) address = 12'($urandom);
      else begin
        index   = $urandom % REG_COUNT;
        address = 12'(reg_table(index).offset);
      end
      // keep the datapath reset mostly off so that every kind of access happens
      if (address == 12'h010) apb(1, address, $urandom & 32'hB, 4'($urandom), data);
      else apb($urandom % 2, address, $urandom, 4'($urandom), data);
    end
    status = '0;
    mon = '0;
    trunc_taken = 0;
    egress_rst_done = 1;
    write_reg(12'h010, 0);
    egress_rst_done = 0;
  endtask

  initial begin
    model_reset();
    idle(4);
    #1 i_rst_n = 1;
    idle(1);
    test_reset_values();
    test_unmapped();
    test_access_types();
    test_commit_atomic();
    test_w1c_race();
    test_snapshot_race();
    test_dp_reset_hold();
    test_truncation();
    test_capture();
    test_access_after_reset();
    test_signed_status();
    test_random();
    test_commit_atomic();
    idle(4);
    $display("checks %0d, errors %0d", checks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge i_clk);
    $fatal(1, "watchdog: test did not finish in %0d clocks", WATCHDOG_CLOCKS);
  end

endmodule
