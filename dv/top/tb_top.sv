// Top-level testbench: channel files in, LLR stream scored against the transmitted bits.
`timescale 1ps / 1ps
module tb_top #(
    parameter int LANES = 16,
    parameter bit ENABLE_CDC = 1'b1,
    parameter bit ENABLE_MON = 1'b1
);
  import pdsp_pkg::*;
  import pdsp_tb_pkg::*;

  localparam int HALF_PERIOD = 1302;  // ps, 384 MHz
  localparam int STEP_SUPERFRAME = 4;  // laser steps of the directed tests
  localparam int STAGE_TRACKING = 6;

  logic clk;
  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  pdsp_tb_if #(.LANES(LANES)) bus (.clk(clk));

  pdsp_top #(
      .LANES     (LANES),
      .ENABLE_CDC(ENABLE_CDC),
      .ENABLE_MON(ENABLE_MON)
  ) dut (
      .i_clk    (clk),
      .i_rst_n  (bus.rst_n),
      .i_adc_xi (bus.adc_xi),
      .i_adc_xq (bus.adc_xq),
      .i_adc_yi (bus.adc_yi),
      .i_adc_yq (bus.adc_yq),
      .i_psel   (bus.psel),
      .i_penable(bus.penable),
      .i_pwrite (bus.pwrite),
      .i_paddr  (bus.paddr),
      .i_pwdata (bus.pwdata),
      .i_pstrb  (bus.pstrb),
      .i_pprot  (bus.pprot),
      .o_prdata (bus.prdata),
      .o_pready (bus.pready),
      .o_pslverr(bus.pslverr),
      .o_irq    (bus.irq),
      .o_tvalid (bus.tvalid),
      .i_tready (bus.tready),
      .o_tdata  (bus.tdata),
      .o_tkeep  (bus.tkeep),
      .o_tlast  (bus.tlast),
      .o_tuser  (bus.tuser)
  );

  // TESTBENCH OBJECTS
  pdsp_scenario sc;
  pdsp_adc_driver #(LANES) adc;
  pdsp_apb_agent #(LANES) apb;
  pdsp_scoreboard #(LANES) sb;
  pdsp_axis_monitor #(LANES) mon;
  pdsp_coverage cov;

  string test_name;
  int seed;
  int need_superframes;
  real ber_limit;
  int errors_seen;
  bit expect_overflow;
  bit expect_cut;
  int reset_kind;
  bit reset_under_stall;

  // WATCHDOG
  longint cycle;
  longint watchdog_limit;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (watchdog_limit != 0 && cycle > watchdog_limit)
      $fatal(1, "watchdog: test %s still running after %0d clocks", test_name, cycle);
  end

  // CHANNEL
  function automatic void set_scenario();
    int value;
    int step_superframe;
    case (test_name)
      "basic":   ;
      "ppm_pos": sc.ppm = 100;
      "ppm_neg": sc.ppm = -100;
      "random": begin
        sc.srandom(seed);
        if (!sc.randomize()) $fatal(1, "scenario randomization failed");
        if (!ENABLE_CDC) sc.cd_ps_nm = 0;
        sc.rot_angle_milli = -1;
      end

      // linewidth near 1e-3 of the symbol rate and high dispersion
      "random_far": begin
        sc.srandom(seed);
        if (!sc.randomize() with {
              linewidth_khz inside {[28000 : 30500]};
              cd_ps_nm inside {[-19000 : -12000], [12000 : 19000]};
            })
          $fatal(1, "scenario randomization failed");
        if (!ENABLE_CDC) sc.cd_ps_nm = 0;
        sc.rot_angle_milli = -1;
      end
      "lanes80": sc.superframes = 12;  // the carrier measurement alone takes 5 superframes here
      "if_pos": sc.if_mhz = 3507;
      "if_neg": sc.if_mhz = -3507;

      // carrier far off centre at full dispersion, so the cdc mask must follow it
      "if_pos_cd", "if_neg_cd": begin
        sc.if_mhz = (test_name == "if_pos_cd") ? 3507 : -3507;
        sc.cd_ps_nm = 20000;
      end
      "freq_step": begin
        sc.linewidth_khz = 30500;
        sc.superframes   = 12;
        sc.lo_step_symbol.push_back(7 * SF_LEN + 30000);
        sc.lo_step_mhz.push_back(300);
        sc.tx_step_symbol.push_back(8 * SF_LEN + 20000);
        sc.tx_step_mhz.push_back(-300);
      end
      "foe_restart": begin
        sc.if_mhz = 1000;
        sc.superframes = 8;
      end
      "foe_alias": begin
        sc.if_mhz = -400;
        sc.superframes = 9;
        sc.tx_step_symbol.push_back(STEP_SUPERFRAME * SF_LEN + 30000);
        sc.tx_step_mhz.push_back(3900);
      end
      "lo_step_pos", "lo_step_neg": begin
        sc.linewidth_khz = 30500;
        sc.lo_share_percent = 0;
        sc.cd_ps_nm = (test_name == "lo_step_pos") ? 20000 : -20000;
        sc.superframes = 12;
        sc.lo_step_symbol.push_back(STEP_SUPERFRAME * SF_LEN + 30000);
        sc.lo_step_mhz.push_back((test_name == "lo_step_pos") ? 300 : -300);
      end
      // An oscillator step of any size at either dispersion, from an offset of half the step
      // on one side to half of it on the other, or from +if_mhz. +clean removes the noise
      // and the linewidth. The step moves by twice the superframes that the carrier
      // measurement adds at wide lane counts, to land in tracking at 80 lanes, and
      // arm_step checks that it does.
      "lo_step": begin
        if (!$value$plusargs("step_mhz=%d", value)) $fatal(1, "lo_step needs +step_mhz");
        if (!$value$plusargs("cd=%d", sc.cd_ps_nm)) $fatal(1, "lo_step needs +cd");
        sc.linewidth_khz = 30500;
        sc.lo_share_percent = 0;
        sc.if_mhz = value / 2;
        void'($value$plusargs("if_mhz=%d", sc.if_mhz));
        if ($test$plusargs("clean")) begin
          sc.linewidth_khz = 0;
          sc.extra = "--noiseless";
        end
        // +step_superframe places the step later, for a channel that acquires slowly
        step_superframe = STEP_SUPERFRAME + 2 * sc.acq_extra;
        void'($value$plusargs("step_superframe=%d", step_superframe));
        sc.superframes = 8 + step_superframe;
        sc.lo_step_symbol.push_back(step_superframe * SF_LEN + 30000);
        sc.lo_step_mhz.push_back(value);
      end

      // the transmit laser stepped from one end of the capture range to the other
      "tx_step_far_cd": begin
        sc.linewidth_khz = 30500;
        sc.lo_share_percent = 0;
        sc.cd_ps_nm = 20000;
        sc.if_mhz = -3500;
        sc.superframes = 12;
        sc.tx_step_symbol.push_back(STEP_SUPERFRAME * SF_LEN + 30000);
        sc.tx_step_mhz.push_back(7000);
      end
      "tx_step_cd": begin
        sc.linewidth_khz = 30500;
        sc.lo_share_percent = 0;
        sc.cd_ps_nm = 20000;
        sc.superframes = 12;
        sc.tx_step_symbol.push_back(STEP_SUPERFRAME * SF_LEN + 30000);
        sc.tx_step_mhz.push_back(300);
      end
      "slip_pilot": begin
        sc.superframes = 11;
        sc.slip_symbol.push_back(7 * SF_LEN + 64 * 200 + 63);
        sc.slip_quadrants.push_back(1);
        sc.slip_symbol.push_back(8 * SF_LEN + 64 * 500 + 63);
        sc.slip_quadrants.push_back(-1);
      end
      "y_onto_x": begin
        sc.y_off_until = 2 * SF_LEN;
        sc.rot_angle_milli = 700;
        sc.superframes = 11;
      end
      "stall_wrap": sc.ppm = 100;
      "overflow", "nocdc", "nomon": ;
      "rst", "rst_stall", "dprst", "dprst_stall": sc.superframes = 13;
      "target": set_target_scenario();
      "cover": set_cover_scenario();
      default:
      if (acq_owns(test_name)) set_acq_scenario();
      else if (cfg_owns(test_name)) set_cfg_scenario();
      else if (dgd_owns(test_name)) set_dgd_scenario();
      else $fatal(1, "unknown test %s", test_name);
    endcase
    void'($value$plusargs("superframes=%d", sc.superframes));
  endfunction

  // Operating point of the targets, with the figures the measurement script sweeps.
  // Channel figures given by plusarg replace the scenario's own
  function automatic void channel_plusargs();
    int value;
    if ($value$plusargs("snr_centi=%d", value)) sc.snr_centi_db = value;
    if ($value$plusargs("if_mhz=%d", value)) sc.if_mhz = value;
    if ($value$plusargs("cd=%d", value)) sc.cd_ps_nm = value;
    if ($value$plusargs("dgd=%d", value)) sc.dgd_ps = value;
    if ($value$plusargs("rot=%d", value)) sc.rot_krad = value;
    if ($value$plusargs("lo_share=%d", value)) sc.lo_share_percent = value;
  endfunction

  function automatic void set_target_scenario();
    int value;
    int slips;
    int steps;
    int lo_steps;
    sc.srandom(seed);
    sc.linewidth_khz = 30500;
    sc.cd_ps_nm = 20000;
    sc.if_mhz = $urandom_range(0, 7000) - 3500;
    sc.lo_mhz = $urandom_range(0, 1000) - 500;
    sc.start_symbol = $urandom_range(600, 65000);
    sc.rot_angle_milli = -1;
    sc.superframes = 12;
    sc.lo_share_percent = 0;
    channel_plusargs();
    if (!$value$plusargs("slips=%d", slips)) slips = 0;
    if (!$value$plusargs("steps=%d", steps)) steps = 0;
    if (!$value$plusargs("lo_steps=%d", lo_steps)) lo_steps = 0;
    if (slips + steps + lo_steps != 0) place_target_events(slips, steps, lo_steps);
  endfunction

  // TARGET 2 EVENTS
  // Slips come first, then the transmit laser steps, then the oscillator steps, each
  // event far enough past the one before that no two spans meet. A step's span lasts
  // until foe's estimate holds within 30 MHz, and at the reset gains that takes about
  // 3,400 beats after a 300 MHz step: the fast updates to half the fast threshold, then
  // some 176 updates at normal gain from there to 30 MHz. An oscillator step that moves
  // the symbols beyond frame's position search costs a frame relock, and frame delivers
  // again from the second header after its lock loss, so such a step is given four
  // superframes. The first event moves by the superframes that the carrier measurement
  // adds to acquisition at wide lane counts.
  localparam int SLIP_GAP = 2048;  // symbols, plus up to 1,023 at random
  localparam int TX_STEP_GAP = 3500 * LANES + 16384;
  localparam int LO_STEP_GAP = 4 * SF_LEN;
  localparam int FIRST_EVENT_SUPERFRAME = 7;

  // Moves a position out of the header and the first interval after it.
  function automatic longint clear_of_header(longint at);
    if (at % SF_LEN < HDR_LEN + PILOT_PERIOD) return (at / SF_LEN) * SF_LEN + HDR_LEN + PILOT_PERIOD;
    return at;
  endfunction

  // Slip n cycles through the three places (on a pilot, on the first symbol of a stream
  // beat, inside an interval), then the polarizations (both, X, Y), then the turns
  // (+1, -1, +2, -2 quadrants), so every combination comes once in 36 slips.
  function automatic longint place_slip(int n, longint at);
    int turns[4] = '{1, -1, 2, -2};
    longint symbol;
    int s;
    case (n % 3)
      0: symbol = (at / PILOT_PERIOD) * PILOT_PERIOD + PILOT_PERIOD - 1;
      1: begin
        if (at % SF_LEN > SF_LEN - 2 * PILOT_PERIOD) at = clear_of_header((at / SF_LEN + 1) * SF_LEN);
        s = int'(at % SF_LEN);
        while (sb.payload_p[s] < 0 || sb.payload_p[s] % LANES != 0) s++;
        symbol = (at / SF_LEN) * SF_LEN + s;
      end
      default: begin
        do
          symbol = (at / PILOT_PERIOD) * PILOT_PERIOD + $urandom_range(1, PILOT_PERIOD - 2);
        while (sb.payload_p[symbol%SF_LEN] % LANES == 0);
      end
    endcase
    sc.slip_symbol.push_back(int'(symbol));
    sc.slip_pol.push_back((n / 3) % 3);
    sc.slip_quadrants.push_back(turns[(n/9)%4]);
    return symbol;
  endfunction

  // A step of 100 to 300 MHz either way, turned round where it would take the offset
  // beyond ±3.5 GHz. A transmit step raises the offset and an oscillator step lowers it.
  function automatic int step_size(ref int offset, input bit local_oscillator);
    int size;
    int change;
    size = $urandom_range(100, 300) * ($urandom_range(0, 1) ? 1 : -1);
    change = local_oscillator ? -size : size;
    if (offset + change > 3500 || offset + change < -3500) begin
      size = -size;
      change = -change;
    end
    offset += change;
    return size;
  endfunction

  function automatic void place_target_events(int slips, int steps, int lo_steps);
    longint at;
    longint symbol;
    int offset;
    offset = sc.if_mhz;
    at = longint'(FIRST_EVENT_SUPERFRAME + sc.acq_extra) * SF_LEN + HDR_LEN +
        PILOT_PERIOD * $urandom_range(1, 64);
    for (int n = 0; n < slips; n++) begin
      symbol = place_slip(n, clear_of_header(at));
      at = symbol + SLIP_GAP + $urandom_range(0, 1023);
    end
    for (int n = 0; n < steps; n++) begin
      at = clear_of_header(at);
      sc.tx_step_symbol.push_back(int'(at));
      sc.tx_step_mhz.push_back(step_size(offset, 0));
      at += TX_STEP_GAP + $urandom_range(0, 1023);
    end
    for (int n = 0; n < lo_steps; n++) begin
      at = clear_of_header(at) + lo_step_lead();
      sc.lo_step_symbol.push_back(int'(at));
      sc.lo_step_mhz.push_back(step_size(offset, 1));
      at += LO_STEP_GAP + $urandom_range(0, 8191);
    end

    // the superframe after the last event's is delivered whole and the one after it is
    // the last that the samples hold completely
    sc.superframes = int'(at / SF_LEN) + 3;
    $display(
        "target events: %0d slips, %0d transmit and %0d oscillator steps from superframe %0d to %0d, %0d superframes",
        slips, steps, lo_steps, FIRST_EVENT_SUPERFRAME + sc.acq_extra, at / SF_LEN, sc.superframes);
  endfunction

  // Turn, polarization and place of a slip in the scoreboard's lines.
  function automatic string slip_detail(int i);
    string place;
    string polarization;
    string sign;
    int s;
    s = sc.slip_symbol[i] % SF_LEN;
    if (s % PILOT_PERIOD == PILOT_PERIOD - 1) place = "on a pilot";
    else if (sb.payload_p[s] >= 0 && sb.payload_p[s] % LANES == 0) place = "on a beat boundary";
    else place = "inside an interval";
    // string variables, because a conditional of literals pads the shorter one
    polarization = "XY";
    if (i < sc.slip_pol.size() && sc.slip_pol[i] == 1) polarization = "X";
    if (i < sc.slip_pol.size() && sc.slip_pol[i] == 2) polarization = "Y";
    sign = sc.slip_quadrants[i] > 0 ? "+" : "-";
    return $sformatf("%s%0d %s %s", sign, sc.slip_quadrants[i] > 0 ? sc.slip_quadrants[i] :
                     -sc.slip_quadrants[i], polarization, place);
  endfunction

  // COVERAGE SCENARIOS
  // Short channels of the CI set for the bins that the directed tests leave empty. Each
  // figure that is given by plusarg replaces the quiet channel's own. Slips and transmit
  // steps are placed as in the target runs, or +tx_step places one transmit step of that
  // size alone.
  function automatic void set_cover_scenario();
    int value;
    int slips;
    int steps;
    channel_plusargs();
    if ($value$plusargs("ppm=%d", value)) sc.ppm = value;
    if ($value$plusargs("linewidth=%d", value)) sc.linewidth_khz = value;
    if ($value$plusargs("rot_angle=%d", value)) sc.rot_angle_milli = value;
    if (!$value$plusargs("slips=%d", slips)) slips = 0;
    if (!$value$plusargs("steps=%d", steps)) steps = 0;
    if (slips + steps != 0) place_target_events(slips, steps, 0);
    if ($value$plusargs("tx_step=%d", value)) begin
      if (slips + steps != 0) $fatal(1, "+tx_step comes without other events");
      sc.tx_step_symbol.push_back(FIRST_EVENT_SUPERFRAME * SF_LEN + 30000);
      sc.tx_step_mhz.push_back(value);
      sc.superframes = FIRST_EVENT_SUPERFRAME + 3;
    end
  endfunction

  // The FEC takes every beat with +no_stall, and stalls at random within its contract
  // otherwise.
  task automatic cover_run();
    mon.mode = $test$plusargs("no_stall") ? READY_ALWAYS : READY_RANDOM;
  endtask

  // Progress line every 4,096 clocks.
  always @(posedge clk) begin
    if (bus.rst_n && cycle % 4096 == 0 && sb != null)
      $display(
          "progress %0d: stage %0d, tr lock %0d ratio %0d, eq conv %0d dd %0d, foe lock %0d freq %0d, frame lock %0d, superframes %0d",
          cycle,
          dut.status.acq.stage,
          dut.status.tr.lock,
          int'(dut.status.tr.ratio_offset),
          dut.status.eq.converged,
          dut.status.eq.dd,
          dut.status.foe.lock,
          int'(dut.status.foe.freq),
          dut.status.frame.lock,
          sb.superframes
      );
  end

  // EVENT TRACE
  // +trace prints every stage change and status pulse, and each run of beats that
  // enter frame with the step flag, with the transmit symbol at the converters.
  bit trace;
  bit step_run;
  longint step_run_from;
  int stage_last;
  logic los_last;

  always @(posedge clk) begin
    if (trace && bus.rst_n && sc != null) begin
      if (dut.status.ingress.los !== los_last)
        $display("trace %0d (symbol %0d): LOS %0d", cycle, input_symbol(), dut.status.ingress.los);
      los_last <= dut.status.ingress.los;
      if (int'(dut.status.acq.stage) != stage_last)
        $display("trace %0d (symbol %0d): stage %0d", cycle, input_symbol(), dut.status.acq.stage);
      stage_last <= int'(dut.status.acq.stage);
      if (dut.status.frame.lock_found) $display("trace %0d: frame lock found", cycle);
      if (dut.status.frame.lock_lost) $display("trace %0d: frame lock lost", cycle);
      if (dut.status.frame.pol_same) $display("trace %0d: frame pol_same", cycle);
      if (dut.status.foe.lock_lost) $display("trace %0d: foe lock lost", cycle);
      if (dut.status.foe.bound_restart) $display("trace %0d: foe bound restart", cycle);
      if (dut.status.eq.diverged) $display("trace %0d: eq diverged", cycle);
      if (dut.status.eq.singular) $display("trace %0d: eq singular", cycle);
      if (dut.status.acq.watchdog)
        $display("trace %0d: watchdog in stage %0d", cycle, dut.status.acq.stage);
      if (dut.unwrap_valid && dut.unwrap_side.step && !step_run) begin
        step_run <= 1;
        step_run_from <= cycle;
      end
      if (dut.unwrap_valid && !dut.unwrap_side.step && step_run) begin
        step_run <= 0;
        $display("trace %0d: step flag into frame from clock %0d", cycle, step_run_from);
      end
    end
  end

  // Lock losses explain superframes that were never delivered.
  always @(posedge clk) begin
    if (bus.rst_n && dut.status.frame.lock_lost && sb != null) sb.note_lock_loss();
  end

  // FOE AGAINST THE CHANNEL
  // A laser step's span lasts until foe's estimate holds within 30 MHz of the channel's
  // offset. The converter symbol of the last clock outside that band marks it, so the
  // span ends later than the symbol foe was estimating on by the chain's latency.
  localparam real SETTLE_MHZ = 30.0;
  localparam real MHZ_PER_STEP = 30500.0 / 65536.0;  // foe freq unit at 30.5 GBaud
  int step_event[$];  // scoreboard event of each laser step, in symbol order
  longint step_at[$];
  int step_offset[$];  // channel offset after the step, MHz
  longint step_outside[$];  // converter symbol of the last clock outside the band, -1 none

  function automatic void list_steps();
    int order[$];
    int offset;
    int slips;
    int tx_steps;
    int i;
    longint at;
    slips = sc.slip_symbol.size();
    tx_steps = sc.tx_step_symbol.size();
    for (int k = 0; k < tx_steps + sc.lo_step_symbol.size(); k++) order.push_back(k);
    order.sort() with (item < tx_steps ? sc.tx_step_symbol[item] : sc.lo_step_symbol[item-tx_steps]);
    offset = sc.if_mhz;
    foreach (order[k]) begin
      i = order[k];
      if (i < tx_steps) begin
        at = sc.tx_step_symbol[i];
        offset += sc.tx_step_mhz[i];
      end else begin
        at = sc.lo_step_symbol[i-tx_steps];
        offset -= sc.lo_step_mhz[i-tx_steps];
      end
      step_event.push_back(slips + i);
      step_at.push_back(at);
      step_offset.push_back(offset);
      step_outside.push_back(-1);
    end
  endfunction

  always @(posedge clk) begin
    longint symbol;
    real error;
    int current;
    if (bus.rst_n && adc != null && adc.running && step_at.size() != 0) begin
      symbol  = input_symbol();
      current = -1;
      foreach (step_at[k]) if (step_at[k] <= symbol) current = k;
      if (current >= 0) begin
        error = real'(int'(dut.status.foe.freq)) * MHZ_PER_STEP - real'(step_offset[current]);
        if (error > SETTLE_MHZ || error < -SETTLE_MHZ) step_outside[current] = symbol;
      end
    end
  end

  // Hands the scoreboard the symbol from which each step's estimate held.
  function automatic void settle_steps();
    longint settled;
    foreach (step_at[k]) begin
      settled = step_outside[k] < 0 ? step_at[k] : step_outside[k] + 1;
      sb.set_settled(step_event[k], settled);
      $display("step at symbol %0d to an offset of %0d MHz: estimate within %0.0f MHz from symbol %0d, %0d after the step",
               step_at[k], step_offset[k], SETTLE_MHZ, settled, settled - step_at[k]);
    end
  endfunction

  // A local-oscillator step enters after the dispersion, so the compensating filter
  // spreads it over up to 96 symbols each side at 20,000 ps/nm (its 192-sample half
  // width). The equalizer and the phase window add a few more.
  function automatic int lo_step_lead();
    int magnitude;
    magnitude = (sc.cd_ps_nm < 0) ? -sc.cd_ps_nm : sc.cd_ps_nm;
    return (96 * magnitude + 19999) / 20000 + 9;
  endfunction

  // The run ends once every event has a delivered superframe after it.
  function automatic int last_event_superframe();
    int last = -1;
    foreach (sc.slip_symbol[i])
    last = (sc.slip_symbol[i] / SF_LEN > last) ? sc.slip_symbol[i] / SF_LEN : last;
    foreach (sc.tx_step_symbol[i])
    last = (sc.tx_step_symbol[i] / SF_LEN > last) ? sc.tx_step_symbol[i] / SF_LEN : last;
    foreach (sc.lo_step_symbol[i])
    last = (sc.lo_step_symbol[i] / SF_LEN > last) ? sc.lo_step_symbol[i] / SF_LEN : last;
    foreach (sc.los_symbol[i])
    last = ((sc.los_symbol[i] + sc.los_length[i]) / SF_LEN + 2 > last) ?
          (sc.los_symbol[i] + sc.los_length[i]) / SF_LEN + 2 : last;
    return last;
  endfunction

  // CONFIGURATION
  task automatic check_identity();
    bit [31:0] value;
    apb.read("PDSP_ID", value);
    if (value != BLOCK_ID) $error("ID reads 0x%08x", value);
    apb.read("PDSP_BUILD", value);
    if (value[1:0] != {ENABLE_MON, ENABLE_CDC}) $error("BUILD reads 0x%08x", value);
  endtask

  // The other fields of PDSP_CDC keep their reset values, the re-centre distance among them.
  function automatic bit [31:0] cdc_word(int cd_ps_nm);
    return (32'(apb.addr("PDSP_CDC_RESET")) & ~32'(apb.addr("PDSP_CDC_DISP_MASK"))) |
        32'(unsigned'(16'(cd_ps_nm)));
  endfunction

  task automatic configure();
    apb.write("PDSP_ACQ_CTRL", 32'(1) << apb.addr("PDSP_ACQ_CTRL_SKIP_SCAN_SHIFT"));
    apb.write("PDSP_CDC", cdc_word(sc.cd_ps_nm));
    apb.write("PDSP_IRQ_ENABLE", apb.addr("PDSP_IRQ_STATUS_OVERFLOW_MASK") | apb.addr(
              "PDSP_IRQ_STATUS_CUT_MASK"));
    acq_configure();
    cfg_configure();
    apply_register_overrides();
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_COMMIT_MASK"));
  endtask

  // +reg=NAME:VALUE,NAME:VALUE writes registers before the commit, for bring-up runs.
  task automatic apply_register_overrides();
    string text;
    string item;
    string name;
    int value;
    int start;
    if (!$value$plusargs("reg=%s", text)) return;
    text  = {text, ","};
    start = 0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == ",") begin
        item  = text.substr(start, i - 1);
        start = i + 1;
        for (int j = 0; j < item.len(); j++) begin
          if (item[j] == ":") begin
            name  = item.substr(0, j - 1);
            value = item.substr(j + 1, item.len() - 1).atohex();
          end
        end
        $display("register override: %s = 0x%08x", name, value);
        apb.write(name, value);
      end
    end
  endtask

  // RESETS
  task automatic chip_reset(int clocks);
    @(negedge clk);
    bus.rst_n = 1'b0;
    for (int i = 0; i < clocks; i++) @(negedge clk);
  endtask

  // Releases i_rst_n with the access phase of an ID read in the first clock after it.
  task automatic release_with_access();
    bit [31:0] value;
    bit slverr;
    bit done;
    done = 0;
    fork
      begin
        apb.access(0, PADDR_W'(apb.addr("PDSP_ID")), 32'h0, 4'h0, value, slverr);
        done = 1;
      end
    join_none
    #1;
    @(negedge clk);
    @(negedge clk);
    bus.rst_n = 1'b1;
    wait (done);
    if (value != BLOCK_ID || slverr)
      $error("ID read in the first clock after reset gave 0x%08x, PSLVERR %0d", value, slverr);
  endtask

  task automatic wait_superframes(int count);
    while (sb.superframes < count) begin
      @(negedge clk);
      if (adc.exhausted) begin
        $error("samples ran out with %0d of %0d superframes scored", sb.superframes, count);
        return;
      end
    end
  endtask

  // The reset comes a random time into the second superframe, or at +reset_at clocks.
  task automatic wait_reset_point();
    longint at;
    if ($value$plusargs("reset_at=%d", at)) begin
      while (cycle < at) @(negedge clk);
      return;
    end
    wait_superframes(1);
    repeat ($urandom_range(200, 1500)) @(negedge clk);
  endtask

  task automatic mid_traffic_chip_reset(bit stall);
    wait_reset_point();
    if (stall) begin
      mon.mode = READY_HOLD;
      repeat (40) @(negedge clk);
    end
    chip_reset(16);
    sb.reset_cut(0);
    mon.mode = READY_RANDOM;
    release_with_access();
    configure();
    cov.sample_stream(int'(mon.mode), 1, stall);
  endtask

  task automatic mid_traffic_datapath_reset(bit stall);
    bit [31:0] value;
    bit slverr;
    wait_reset_point();
    if (stall) begin
      mon.mode = READY_HOLD;
      repeat (20) @(negedge clk);
    end
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_DP_RESET_MASK"));
    if (stall) begin
      repeat (15) @(negedge clk);
      if (!bus.tvalid) $display("note: no beat was presented when the stall ended");
      mon.mode = READY_RANDOM;
    end
    while (!dut.egress_rst_done) @(negedge clk);
    expect_cut = sb.in_superframe;
    sb.reset_cut(1);
    repeat (8) @(negedge clk);

    // The hold ends with this write because egress is already in its reset, so the
    // read's setup phase falls in the first clock after the datapath reset.
    apb.write_then_read(PADDR_W'(apb.addr("PDSP_CTRL")), 32'h0, PADDR_W'(apb.addr("PDSP_ID")),
                        value, slverr);
    if (!dut.unit_rst_n) $error("datapath reset still held after DP_RESET was cleared");
    if (value != BLOCK_ID || slverr)
      $error("ID read after the datapath reset gave 0x%08x, PSLVERR %0d", value, slverr);
    cov.sample_stream(int'(mon.mode), 2, stall);
  endtask


  // CARRIER RESTART AND STEP TESTS
  bit count_pulses;
  int foe_lock_lost_pulses;
  int foe_bound_pulses;
  int frame_lock_lost_pulses;
  int acq_restart_pulses;
  bit left_tracking;

  always @(posedge clk) begin
    if (!count_pulses || !bus.rst_n) begin
      foe_lock_lost_pulses <= 0;
      foe_bound_pulses <= 0;
      frame_lock_lost_pulses <= 0;
      acq_restart_pulses <= 0;
      left_tracking <= 0;
    end else begin
      foe_lock_lost_pulses <= foe_lock_lost_pulses + int'(dut.status.foe.lock_lost);
      foe_bound_pulses <= foe_bound_pulses + int'(dut.status.foe.bound_restart);
      frame_lock_lost_pulses <= frame_lock_lost_pulses + int'(dut.status.frame.lock_lost);
      acq_restart_pulses <= acq_restart_pulses + int'(dut.status.acq.restart);
      if (dut.status.acq.stage != 3'(STAGE_TRACKING)) left_tracking <= 1;
    end
  end

  // Transmit symbol at the converters now, from the played clocks.
  function automatic longint input_symbol();
    return longint'(sc.first_symbol + real'(adc.clocks) * 2.0 * LANES * 30.5 / 61.44);
  endfunction

  task automatic wait_tracking();
    while (dut.status.acq.stage != 3'(STAGE_TRACKING) || !dut.status.frame.lock) begin
      @(negedge clk);
      if (adc.exhausted) $fatal(1, "samples ran out before the receiver reached tracking");
    end
  endtask

  // Clears the foe interrupt bits and the counters, then counts status pulses from here.
  task automatic arm_foe_events();
    apb.write("PDSP_IRQ_STATUS", apb.addr("PDSP_IRQ_STATUS_FOE_LOCK_LOST_MASK") | apb.addr(
              "PDSP_IRQ_STATUS_FOE_BOUND_MASK"));
    count_pulses = 0;
    @(negedge clk);
    @(negedge clk);
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_SNAPSHOT_MASK"));
    count_pulses = 1;
  endtask

  // A lock loss of foe in tracking restarts foe alone. The lock thresholds are set to zero
  // for one lock loss, then restored.
  task automatic force_foe_restart();
    bit [31:0] restore;
    int waited;
    wait_superframes(1);
    wait_tracking();
    arm_foe_events();
    sb.rotation_free_from = input_symbol() - 8192;
    $display("foe restart: forcing a lock loss at clock %0d, input symbol %0d", cycle,
             input_symbol());
    apb.read("PDSP_FOE_LOCK", restore);
    apb.write("PDSP_FOE_LOCK", 32'h0);
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_COMMIT_MASK"));
    waited = 0;
    while (foe_lock_lost_pulses == 0 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (foe_lock_lost_pulses == 0) $error("foe kept its lock with both thresholds at zero");
    apb.write("PDSP_FOE_LOCK", restore);
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_COMMIT_MASK"));
    $display("foe restart: lock lost after %0d clocks, thresholds restored", waited);
  endtask

  // A laser step: from its first affected symbol on nothing may leave wrong and unflagged.
  task automatic arm_step();
    longint step_symbol;
    step_symbol = (sc.tx_step_symbol.size() != 0) ? sc.tx_step_symbol[0] :
        sc.lo_step_symbol[0] - lo_step_lead();
    wait_superframes(1);
    wait_tracking();
    if (test_name == "lo_step" && input_symbol() >= step_symbol)
      $error("tracking reached at symbol %0d, after the step reached the converters at %0d",
             input_symbol(), step_symbol);
    arm_foe_events();
    sb.rotation_free_from = step_symbol;
  endtask

  // Checks what foe and the sequencer report against the restart the test caused.
  task automatic check_foe_events(bit expect_bound);
    bit [31:0] lock_lost;
    bit [31:0] bound;
    bit [31:0] irq_status;
    bit [31:0] lost_mask;
    bit [31:0] bound_mask;
    bit [31:0] enable;
    int pulses_lost;
    int pulses_bound;
    lost_mask  = apb.addr("PDSP_IRQ_STATUS_FOE_LOCK_LOST_MASK");
    bound_mask = apb.addr("PDSP_IRQ_STATUS_FOE_BOUND_MASK");
    apb.read("PDSP_IRQ_STATUS", irq_status);
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_SNAPSHOT_MASK"));
    pulses_lost  = foe_lock_lost_pulses;
    pulses_bound = foe_bound_pulses;
    apb.read("PDSP_CNT_FOE_LOCK_LOST", lock_lost);
    apb.read("PDSP_CNT_FOE_BOUND", bound);
    $display(
        "foe events: %0d lock_lost and %0d bound_restart pulses, CNT_FOE_LOCK_LOST %0d, CNT_FOE_BOUND %0d, IRQ_STATUS 0x%04x, %0d acq restarts, frame lock lost %0d times, left tracking %0d",
        pulses_lost, pulses_bound, lock_lost, bound, irq_status, acq_restart_pulses,
        frame_lock_lost_pulses, left_tracking);
    if (pulses_lost == 0) $error("no foe.lock_lost pulse after the restart");
    if (lock_lost != 32'(pulses_lost))
      $error("CNT_FOE_LOCK_LOST is %0d after %0d lock_lost pulses", lock_lost, pulses_lost);
    if (bound != 32'(pulses_bound))
      $error("CNT_FOE_BOUND is %0d after %0d bound_restart pulses", bound, pulses_bound);
    if ((irq_status & lost_mask) == 0) $error("IRQ_STATUS.FOE_LOCK_LOST clear after a lock loss");
    if (pulses_bound != 0 && (irq_status & bound_mask) == 0)
      $error("IRQ_STATUS.FOE_BOUND clear after a bound restart");
    if (pulses_bound == 0 && (irq_status & bound_mask) != 0)
      $error("IRQ_STATUS.FOE_BOUND set with no bound restart");
    if (expect_bound && pulses_bound == 0)
      $display("note: foe lost its lock without a bound restart");
    if (!expect_bound && pulses_bound != 0)
      $error("bound restart with the estimate inside its range");
    if (acq_restart_pulses == 0) $error("no acq.restart pulse for the foe restart");
    if (left_tracking) $error("the sequencer left tracking for a foe lock loss");
    if (frame_lock_lost_pulses != 0) $error("frame lost its lock with the foe restart");
    if (!dut.status.foe.lock) $error("foe not locked again by the end of the test");

    // the pending bit reaches o_irq once enabled, and clearing it drops o_irq
    apb.read("PDSP_IRQ_ENABLE", enable);
    apb.write("PDSP_IRQ_ENABLE", lost_mask);
    repeat (2) @(negedge clk);
    if (!bus.irq) $error("FOE_LOCK_LOST pending and enabled, o_irq low");
    apb.write("PDSP_IRQ_STATUS", lost_mask);
    repeat (2) @(negedge clk);
    if (bus.irq) $error("o_irq high after FOE_LOCK_LOST was cleared");
    apb.write("PDSP_IRQ_ENABLE", enable);
  endtask

  function automatic bit step_test();
    return test_name inside {"foe_alias", "lo_step_pos", "lo_step_neg", "lo_step", "tx_step_cd",
                             "tx_step_far_cd"};
  endfunction

  // First affected symbol of the step of a step test, which holds no other event.
  function automatic longint step_event_symbol();
    if (sb.event_symbol.size() != 1) $fatal(1, "a step test needs exactly one event");
    return sb.event_symbol[0];
  endfunction

  // A step test runs on until the link is back and two superframes after the step's own
  // were scored, or until the samples end.
  task automatic wait_relock();
    int scored;
    scored = -1;
    while (!adc.exhausted) begin
      if (sb.superframes != scored) begin
        scored = sb.superframes;
        if (sb.last_tx >= last_event_superframe() + 2 && sb.relock_symbol(step_event_symbol()) >= 0)
          return;
      end
      @(negedge clk);
    end
  endtask

  // Recovery times of the sequencer section at 16 and 80 lanes, from the step symbol.
  // Steps above 1 GHz move the symbols beyond frame's search, so their time spans the
  // headers up to frame's relock.
  localparam int MISS_LIMIT = 3;  // reset frame miss_limit

  // Flag length L_f of a followed step, from foe's reset gains
  localparam real FOE_STEP_LEVEL_MHZ = 179.0;  // innovation's step level
  localparam real FOE_SETTLE_MHZ = 59.6;  // half of fast_thresh
  localparam int FOE_FAST_SHIFT = 1;  // m_fast

  function automatic int flag_beats(int magnitude);
    real ratio;
    int updates;
    if (real'(magnitude) < FOE_STEP_LEVEL_MHZ) return 0;
    ratio = 2.0 ** FOE_FAST_SHIFT / (2.0 ** FOE_FAST_SHIFT - 1.0);
    updates = int'($ceil($ln(real'(magnitude) / FOE_SETTLE_MHZ) / $ln(ratio)));
    return 47 + 16 * (updates + 1);
  endfunction

  function automatic longint followed_recovery(int flag);
    return longint'(64 + flag) * LANES + 1024 + 5 * LANES + 512;
  endfunction

  // Steps up to 300 MHz take L_f from its formula, larger ones from the table.
  function automatic longint stated_recovery(int step_mhz, output bit followed);
    int magnitude;
    magnitude = (step_mhz < 0) ? -step_mhz : step_mhz;
    followed  = magnitude <= 1000;
    if (magnitude <= 300) return followed_recovery(flag_beats(magnitude));
    if (LANES != 16 && LANES != 80) return -1;
    case (magnitude)
      500: return followed_recovery((LANES == 16) ? 152 : 136);
      1000: return followed_recovery((LANES == 16) ? 153 : 152);
      2000, 3500: return 64 * LANES + longint'(MISS_LIMIT + 2) * SF_LEN;
      default: return -1;
    endcase
  endfunction

  function automatic void check_lo_relock(longint relock);
    longint step;
    longint recovery;
    longint bound;
    longint next_header_end;
    longint span_end;
    int payload;
    int lost;
    bit followed;
    step = sc.lo_step_symbol[0];
    recovery = stated_recovery(sc.lo_step_mhz[0], followed);
    // A followed step moves the symbols by at most 5 positions within the range of cdc, so
    // its time holds at any dispersion there, the no-cdc build's zero among them.
    if (recovery < 0 || sc.cd_ps_nm > 20000 || sc.cd_ps_nm < -20000 ||
        (!followed && sc.cd_ps_nm != 20000 && sc.cd_ps_nm != -20000)) begin
      $error("no recovery time is stated for an oscillator step of %0d MHz at %0d ps/nm and %0d lanes",
             sc.lo_step_mhz[0], sc.cd_ps_nm, LANES);
      return;
    end
    bound = step + recovery;
    next_header_end = ((step - HDR_LEN + 1 + SF_LEN - 1) / SF_LEN) * SF_LEN + HDR_LEN - 1;
    if (followed && next_header_end <= bound)
      $fatal(
          1,
          "the step at symbol %0d is placed where a header ends within the recovery time",
          sc.lo_step_symbol[0]
      );
    span_end = bound + sb.RELOCK_SPAN * PILOT_PERIOD;
    if (span_end > longint'(sb.last_tx + 1) * SF_LEN) span_end = longint'(sb.last_tx + 1) * SF_LEN;
    sb.count_erased(bound, span_end, payload, lost);
    $display(
        "relock: %0d of %0d payload symbols erased or absent from symbol %0d, the recovery time of %0d after the step, to %0d",
        lost, payload, bound, recovery, span_end);
    if (relock < 0 || relock > (bound / PILOT_PERIOD + 1) * PILOT_PERIOD)
      $error("the link is not back within %0d symbols of the step (symbol %0d)", recovery, bound);
    if (payload == 0) $error("no superframe was scored after the recovery time");
    else if (50 * lost > payload)
      $error("%0d of %0d payload symbols lost after the recovery time", lost, payload);
    else if ($test$plusargs("clean") && lost != 0)
      $error("%0d of %0d payload symbols erased or absent on a clean channel after the recovery time of %0d symbols (symbol %0d)",
             lost, payload, recovery, bound);
  endfunction

  // The link must be back after a step, and the last superframe scored whole again:
  // no more than 2% erased.
  function automatic void check_relock();
    int first_clean;
    int step_superframe;
    longint step_symbol;
    longint relock;
    step_symbol = step_event_symbol();
    relock = sb.relock_symbol(step_symbol);
    if (relock < 0)
      $error(
          "the link is not back for %0d intervals in a row after the step at symbol %0d",
          sb.RELOCK_SPAN,
          step_symbol
      );
    else
      $display(
          "relock: delivered from symbol %0d, %0d symbols (%0d clocks) after the step",
          relock,
          relock - step_symbol,
          longint'(real'(relock - step_symbol) * 61.44 / (2.0 * LANES * 30.5))
      );
    if (sc.lo_step_symbol.size() != 0) check_lo_relock(relock);
    step_superframe = last_event_superframe();
    first_clean = -1;
    foreach (sb.results[i]) begin
      if (sb.results[i].tx_index > step_superframe && first_clean < 0 &&
          sb.results[i].erased < 2 * PAYLOAD_PER_SF / 50)
        first_clean = sb.results[i].tx_index;
    end
    if (first_clean < 0)
      $error("no superframe after the step in superframe %0d was delivered whole", step_superframe);
    else
      $display(
          "relock: superframe %0d is the first one delivered whole after the step in %0d",
          first_clean,
          step_superframe
      );
    if (sb.results.size() == 0 || sb.results[$].erased >= 2 * PAYLOAD_PER_SF / 50)
      $error("the last superframe scored is not delivered whole");
    if (!dut.status.frame.lock || dut.status.acq.stage != 3'(STAGE_TRACKING))
      $error("frame lock or tracking not regained by the end of the test");
  endfunction

  // END OF TEST CHECKS
  task automatic check_counters();
    bit [31:0] overflow;
    bit [31:0] cut;
    bit [31:0] irq_status;
    bit [31:0] overflow_mask;
    bit [31:0] cut_mask;
    overflow_mask = apb.addr("PDSP_IRQ_STATUS_OVERFLOW_MASK");
    cut_mask = apb.addr("PDSP_IRQ_STATUS_CUT_MASK");
    apb.write("PDSP_CTRL", apb.addr("PDSP_CTRL_SNAPSHOT_MASK"));
    apb.read("PDSP_CNT_OVERFLOW", overflow);
    apb.read("PDSP_CNT_CUT", cut);
    apb.read("PDSP_IRQ_STATUS", irq_status);
    $display("counters: overflow %0d, cut %0d, IRQ_STATUS 0x%04x, o_irq %0d, truncation flags %0d",
             overflow, cut, irq_status, bus.irq, sb.truncated_seen);
    if (expect_overflow) begin
      if (overflow == 0) $error("overflow expected, CNT_OVERFLOW is 0");
      if ((irq_status & overflow_mask) == 0) $error("overflow expected, IRQ_STATUS.OVERFLOW clear");
      if (!bus.irq) $error("overflow pending and enabled, o_irq low");
      if (sb.truncated_seen == 0) $error("overflow expected, no superframe carried tuser[1]");
    end else begin
      if (overflow != 0) $error("CNT_OVERFLOW is %0d within the FEC contract", overflow);
      if ((irq_status & overflow_mask) != 0)
        $error("IRQ_STATUS.OVERFLOW set within the FEC contract");
    end
    if (expect_cut && cut == 0 && (irq_status & cut_mask) == 0)
      $error("datapath reset cut a superframe, neither CNT_CUT nor IRQ_STATUS.CUT shows it");
    if (!expect_cut && reset_kind != 1 && cut != 0)
      $error("CNT_CUT is %0d with no datapath reset", cut);

    // clear and see o_irq fall
    apb.write("PDSP_IRQ_STATUS", irq_status & (overflow_mask | cut_mask));
    repeat (2) @(negedge clk);
    apb.read("PDSP_IRQ_STATUS", irq_status);
    if ((irq_status & (overflow_mask | cut_mask)) == 0 && bus.irq)
      $error("o_irq high with no enabled source pending");
  endtask

  // PROTOCOL ASSERTIONS
  property p_stream_hold;
    @(posedge clk) disable iff (!bus.rst_n) bus.tvalid && !bus.tready |=> bus.tvalid && $stable(
        {bus.tdata, bus.tkeep, bus.tlast, bus.tuser}
    );
  endproperty
  a_stream_hold :
  assert property (p_stream_hold)
  else $error("stream beat changed or withdrawn under backpressure");

  a_tvalid_reset :
  assert property (@(posedge clk) !bus.rst_n |=> !bus.tvalid)
  else $error("o_tvalid high during i_rst_n");

  a_pready_reset :
  assert property (@(posedge clk) !bus.rst_n |-> !bus.pready)
  else $error("o_pready high during i_rst_n");

  a_pslverr_idle :
  assert property (@(posedge clk) disable iff (!bus.rst_n) !(bus.psel && bus.penable) |-> !bus.pslverr)
  else $error("o_pslverr outside an access phase");

  a_known :
  assert property (@(posedge clk) disable iff (!bus.rst_n) !$isunknown(
      {bus.tvalid, bus.irq, bus.pready}
  ))
  else $error("control output unknown");

  a_known_beat :
  assert property (@(posedge clk) disable iff (!bus.rst_n) bus.tvalid |-> !$isunknown(
      {bus.tdata, bus.tkeep, bus.tlast, bus.tuser}
  ))
  else $error("stream beat carries unknown bits");

  `include "tb_acq_tests.svh"
  `include "tb_config_tests.svh"
  `include "tb_dgd_tests.svh"

  // FLOAT MODEL REFERENCE
  // A random channel with local-oscillator linewidth at high dispersion carries
  // equalization-enhanced phase noise that the float model of the same algorithms cannot
  // follow either, so its BER and erased fraction are bounded by the float model's on
  // the same samples, over the superframes that both deliver, rather than by ideal QPSK
  // and the fixed erasure limit. The fixed limit stays as the floor of the erasure bound.
  localparam real FLOAT_FACTOR = 2.0;
  localparam int FLOAT_FLOOR = 5;  // bit errors
  localparam int FLOAT_CD_LOW = 2000;  // ps/nm
  bit float_bound;
  real float_erase_floor;  // the test's fixed erasure limit

  function automatic bit float_bound_applies();
    return test_name inside {"random", "random_far"} && sc.linewidth_khz * sc.lo_share_percent > 0 &&
        (sc.cd_ps_nm >= FLOAT_CD_LOW || sc.cd_ps_nm <= -FLOAT_CD_LOW);
  endfunction

  function automatic void check_float_bound();
    int fd;
    int superframe;
    int errors;
    int bits;
    int erased;
    longint float_errors[int];
    longint float_bits[int];
    longint float_erased[int];
    longint rtl_erased;
    longint rtl_symbols;
    longint common_erased;
    longint common_symbols;
    real erased_bound;
    longint rtl_errors;
    longint rtl_bits;
    longint common_errors;
    longint common_bits;
    real bound;
    fd = $fopen({sc.folder, "/float_sf.txt"}, "r");
    if (fd == 0) begin
      sb.fail("the float model wrote no float_sf.txt");
      return;
    end
    while ($fscanf(
        fd, "%d %d %d %d", superframe, errors, bits, erased
    ) == 4) begin
      float_errors[superframe] = errors;
      float_bits[superframe]   = bits;
      float_erased[superframe] = erased;
    end
    $fclose(fd);
    foreach (sb.results[i]) begin
      if (!float_bits.exists(sb.results[i].tx_index)) continue;
      rtl_errors += sb.results[i].errors;
      rtl_bits += sb.results[i].bits;
      common_errors += float_errors[sb.results[i].tx_index];
      common_bits += float_bits[sb.results[i].tx_index];
      rtl_erased += sb.results[i].erased;
      rtl_symbols += 2 * PAYLOAD_PER_SF;
      common_erased += float_erased[sb.results[i].tx_index];
      common_symbols += float_bits[sb.results[i].tx_index] / 2 + float_erased[sb.results[i].tx_index];
    end
    if (common_bits == 0 || rtl_bits == 0) begin
      sb.fail("no superframe delivered by both the RTL and the float model");
      return;
    end
    bound = FLOAT_FACTOR * real'(common_errors) / real'(common_bits);
    if (bound < real'(FLOAT_FLOOR) / real'(rtl_bits)) bound = real'(FLOAT_FLOOR) / real'(rtl_bits);
    $display(
        "float reference: RTL BER %0.3e (%0d in %0d bits), float BER %0.3e (%0d in %0d bits), bound %0.3e",
        real'(rtl_errors) / real'(rtl_bits), rtl_errors, rtl_bits,
        real'(common_errors) / real'(common_bits), common_errors, common_bits, bound);
    if (real'(rtl_errors) / real'(rtl_bits) > bound)
      sb.fail($sformatf(
              "BER %0.3e above the float reference bound %0.3e",
              real'(rtl_errors) / real'(rtl_bits),
              bound
              ));
    erased_bound = FLOAT_FACTOR * real'(common_erased) / real'(common_symbols);
    if (erased_bound < float_erase_floor) erased_bound = float_erase_floor;
    $display(
        "float reference: RTL erased %0.4f (%0d of %0d symbols), float erased %0.4f (%0d of %0d), bound %0.4f",
        real'(rtl_erased) / real'(rtl_symbols), rtl_erased, rtl_symbols,
        real'(common_erased) / real'(common_symbols), common_erased, common_symbols, erased_bound);
    if (real'(rtl_erased) / real'(rtl_symbols) > erased_bound)
      sb.fail($sformatf(
              "erased fraction %0.4f above the float reference bound %0.4f",
              real'(rtl_erased) / real'(rtl_symbols),
              erased_bound
              ));
  endfunction

  // MAIN
  initial begin
    bit [31:0] value;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    if (!$value$plusargs("need=%d", need_superframes)) need_superframes = 2;
    trace = $test$plusargs("trace");

    bus.rst_n = 1'b0;
    sc = new(LANES, seed);
    adc = new(bus);
    apb = new(bus);
    sb = new();
    mon = new(bus, sb);
    cov = new();
    apb.idle();
    adc.drive_next();

    set_scenario();
    if ($test$plusargs("float")) sc.extra = "--float-model";
    float_bound = float_bound_applies();
    if (float_bound) sc.extra = "--float-model";
    sc.describe();
    sc.generate_channel();
    apb.load_map({sc.folder, "/regs.txt"});
    sb.load({sc.folder, "/payload.bin"}, sc.superframes);
    foreach (sc.slip_symbol[i]) sb.add_event(sc.slip_symbol[i], "slip", 0, slip_detail(i));
    foreach (sc.tx_step_symbol[i])
    sb.add_event(sc.tx_step_symbol[i], "tx step", 0, $sformatf("%0d MHz", sc.tx_step_mhz[i]));
    foreach (sc.lo_step_symbol[i]) begin
      sb.add_event(sc.lo_step_symbol[i], "lo step", lo_step_lead(), $sformatf(
                   "%0d MHz", sc.lo_step_mhz[i]));
      $display("lo step at symbol %0d reaches symbols %0d to %0d", sc.lo_step_symbol[i],
               sc.lo_step_symbol[i] - lo_step_lead(), sc.lo_step_symbol[i] + lo_step_lead());
    end
    list_steps();
    cov.sample_scenario(sc);
    ber_limit = (test_name == "target" || float_bound) ? 1.0 : sc.ber_bound;
    watchdog_limit = sc.clocks + 2000;
    if (sc.los_symbol.size() != 0 || sc.tx_step_symbol.size() != 0 || sc.lo_step_symbol.size() != 0)
      sb.erase_limit = 0.5;
    // A forced foe restart, and the frame restart that comes with a divergence, erase up
    // to one superframe, so these tests get the limit of the step tests.
    if (test_name inside {"y_onto_x", "foe_restart", "acq_diverge"}) sb.erase_limit = 0.5;
    // A target run is judged on its own figure, with the erased fraction printed beside it.
    if (test_name == "target") sb.erase_limit = 1.0;
    // With the float reference the erasure limit becomes the floor of its bound, which is
    // checked over the superframes that both deliver.
    if (float_bound) begin
      float_erase_floor = sb.erase_limit;
      sb.erase_limit = 1.0;
    end
    adc.open({sc.folder, "/samples.bin"});

    fork
      adc.run();
      mon.run();
    join_none

    chip_reset(10);
    adc.running = 1;
    release_with_access();
    check_identity();
    configure();

    case (test_name)
      "rst": begin
        reset_kind = 1;
        mid_traffic_chip_reset(0);
      end
      "rst_stall": begin
        reset_kind = 1;
        mid_traffic_chip_reset(1);
      end
      "dprst": begin
        reset_kind = 2;
        mid_traffic_datapath_reset(0);
      end
      "dprst_stall": begin
        reset_kind = 2;
        mid_traffic_datapath_reset(1);
      end
      "stall_wrap": mon.mode = READY_LIMIT;
      "cover": cover_run();
      "foe_restart": begin
        mon.mode = READY_RANDOM;
        force_foe_restart();
      end
      "foe_alias", "lo_step_pos", "lo_step_neg", "lo_step", "tx_step_cd", "tx_step_far_cd": begin
        mon.mode = READY_RANDOM;
        arm_step();
      end
      "overflow", "nocdc", "nomon": begin
        mon.mode = READY_RANDOM;
        if (test_name != "overflow") acq_build_checks();
        wait_superframes(1);
        repeat (3000) @(negedge clk);
        mon.beyond_left = 400;
        mon.mode = READY_BEYOND;
        expect_overflow = 1;
      end
      default: begin
        mon.mode = READY_RANDOM;
        if (acq_owns(test_name)) acq_run();
        else if (cfg_owns(test_name)) cfg_run();
        else if (dgd_owns(test_name)) dgd_run();
      end
    endcase
    cov.sample_stream(int'(mon.mode), reset_kind, 0);

    wait_superframes(sb.superframes + need_superframes);
    while (sb.last_tx <= last_event_superframe()) begin
      @(negedge clk);
      if (adc.exhausted) begin
        $error("samples ran out before superframe %0d was delivered", last_event_superframe() + 1);
        break;
      end
    end
    if (step_test()) wait_relock();

    // A target run scores every superframe that ends before the samples do, as the float
    // model counts every superframe from its lock on.
    if (test_name == "target") while (!adc.exhausted) @(negedge clk);
    mon.mode = READY_ALWAYS;
    if (test_name == "foe_restart" || test_name == "foe_alias")
      check_foe_events(test_name == "foe_alias");
    if (step_test()) check_relock();
    check_counters();
    settle_steps();
    sb.finish();
    foreach (sb.event_outcome[i])
    cov.sample_event(sb.event_kind[i] == "slip" ? ((sb.event_symbol[i] % 64 == 63) ? 1 : 0) : 2,
                     sb.event_outcome[i]);
    if (float_bound) check_float_bound();
    sb.check(need_superframes, ber_limit);
    $display("stream: %0d beats, %0d stalled of %0d clocks, highest stall level %0d/65000",
             mon.beats, mon.stalled, mon.clocks, mon.max_bucket);
    $display("RESULT errors %0d bits %0d erased %0d symbols %0d superframes %0d", sb.errors,
             sb.bits, sb.erased, sb.symbols, sb.superframes);
    errors_seen = sb.failures;
    if (errors_seen != 0) $fatal(1, "%0d scoreboard failures", errors_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
