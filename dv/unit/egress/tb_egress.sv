// Unit testbench of pdsp_egress against a stream model written from the egress specification.
module tb_egress
  import pdsp_pkg::*;
#(
    parameter int LANES = 16,
    parameter int DEPTH = 80
);

  localparam int SYM_W = 11;
  localparam int RATE_NUM = 305 * 10001;  // beats per clock at 30.5 GBaud +100 ppm
  localparam int RATE_DEN = 3072 * 1000;
  localparam int SF_CLOCKS = SF_LEN / LANES;

  // DUT
  logic i_clk = 1'b0;
  logic rst_n = 1'b0;
  logic dp_rst_req = 1'b0;
  logic dp_rst_done;
  egress_cfg_t cfg = '{llr_shift: 3'd3};
  logic in_valid = 1'b0;
  sf_index_t in_index = '0;
  frame_sym_t [LANES-1:0] in_x = '0;
  frame_sym_t [LANES-1:0] in_y = '0;
  logic trunc_pending = 1'b0;
  logic trunc_taken;
  logic tvalid;
  logic tready = 1'b1;
  logic [2*LANES*SLOT_W-1:0] tdata;
  logic [2*LANES*SLOT_W/8-1:0] tkeep;
  logic tlast;
  logic [1:0] tuser;
  egress_status_t status;

  pdsp_egress #(
      .LANES(LANES),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_dp_rst_req   (dp_rst_req),
      .o_dp_rst_done  (dp_rst_done),
      .i_cfg          (cfg),
      .i_valid        (in_valid),
      .i_index        (in_index),
      .i_x            (in_x),
      .i_y            (in_y),
      .i_trunc_pending(trunc_pending),
      .o_trunc_taken  (trunc_taken),
      .o_tvalid       (tvalid),
      .i_tready       (tready),
      .o_tdata        (tdata),
      .o_tkeep        (tkeep),
      .o_tlast        (tlast),
      .o_tuser        (tuser),
      .o_status       (status)
  );

  always #5 i_clk = ~i_clk;

  int errors = 0;
  int checks = 0;
  longint clock = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("clock %0d: %s", clock, what);
      if (errors > 20) $fatal(1, "too many errors");
    end
  endfunction

  always @(posedge i_clk) clock++;

  // REFERENCE MODEL
  // Superframes as the specification defines them, built from the input beats.
  typedef struct {
    bit [SYM_W-1:0] x[$];
    bit [SYM_W-1:0] y[$];
    bit complete;
  } sf_t;

  sf_t expected[$];  // superframes taken at the input, oldest first
  bit model_open = 0;
  int model_shift = 3;
  int two_due = 0;  // superframes whose end made two beats due
  int sf_started = 0;

  function automatic bit [4:0] quantize(input logic signed [7:0] llr, input int shift);
    int magnitude = (llr < 0) ? -int'(llr) : int'(llr);
    int rounding = (shift > 0) ? (1 << (shift - 1)) : 0;
    int level = (magnitude + rounding) >> shift;
    if (level > 15) level = 15;
    return 5'((llr < 0) ? -level : level);
  endfunction

  function automatic bit [SYM_W-1:0] slot_of(input frame_sym_t sym, input int shift);
    if (sym.erase) return 11'h400;
    return {1'b0, quantize(sym.llr1, shift), quantize(sym.llr0, shift)};
  endfunction

  // Input beat as egress sees it in this clock.
  task automatic model_input();
    bit  start_here = 0;
    bit  end_here = 0;
    int  taken = 0;
    sf_t sf;
    if (!rst_n || dp_rst_req || !in_valid) return;
    for (int i = 0; i < LANES; i++) begin
      int s = (int'(in_index) + i) % SF_LEN;
      if (in_x[i].keep && s == HDR_LEN) start_here = 1;
      if (in_x[i].keep && s == SF_LEN - 2) end_here = 1;
    end
    if (start_here) begin
      check(!model_open, "superframe start while one is open");
      model_open  = 1;
      model_shift = cfg.llr_shift;
      sf.complete = 0;
      expected.push_back(sf);
      sf_started++;
    end
    if (!model_open) return;
    for (int i = 0; i < LANES; i++) begin
      int s = (int'(in_index) + i) % SF_LEN;
      if (in_x[i].keep && s >= HDR_LEN && s % PILOT_PERIOD != PILOT_PERIOD - 1) begin
        expected[$].x.push_back(slot_of(in_x[i], model_shift));
        expected[$].y.push_back(slot_of(in_y[i], model_shift));
        taken++;
      end
    end
    if (end_here) begin
      int before_end = expected[$].x.size() - taken;
      if ((before_end % LANES) + taken > LANES) two_due++;
      expected[$].complete = 1;
      model_open = 0;
    end
  endtask

  // SCOREBOARD
  int rx_sf = -1;  // index into expected of the superframe on the stream, -1 none
  int rx_beat = 0;
  bit rx_open = 0;
  bit rx_truncated = 0;  // the last superframe on the stream did not end whole
  bit cause_since_first = 0;  // cut or overflow since the last first beat
  int delivered_whole = 0;
  int delivered_cut = 0;
  int skipped = 0;
  int overflow_count = 0;
  int cut_count = 0;
  int beats_accepted = 0;

  function automatic bit beat_matches(input int sf_index, input int beat);
    int base = beat * LANES;
    int remaining = expected[sf_index].x.size() - base;
    if (remaining <= 0) return 0;
    for (int k = 0; k < LANES && k < remaining; k++) begin
      if (tdata[SLOT_W*k+:SLOT_W] != 16'(expected[sf_index].x[base+k])) return 0;
      if (tdata[SLOT_W*(LANES+k)+:SLOT_W] != 16'(expected[sf_index].y[base+k])) return 0;
    end
    return 1;
  endfunction

  task automatic check_beat_format(input int count);
    for (int k = 0; k < LANES; k++) begin
      bit kept = k < count;
      check(tkeep[2*k+:2] == {2{kept}} && tkeep[2*(LANES+k)+:2] == {2{kept}}, $sformatf(
            "tkeep slot %0d for a beat of %0d symbols", k, count));
      check(
          tdata[SLOT_W*k+SYM_W+:SLOT_W-SYM_W] == 0 && tdata[SLOT_W*(LANES+k)+SYM_W+:SLOT_W-SYM_W] == 0,
          "upper slot bits not zero");
      if (!kept)
        check(tdata[SLOT_W*k+:SLOT_W] == 0 && tdata[SLOT_W*(LANES+k)+:SLOT_W] == 0,
              "unused slot not zero");
      if (tdata[SLOT_W*k+SLOT_ERASE_BIT])
        check(tdata[SLOT_W*k+:SLOT_ERASE_BIT] == 0, "erased symbol with nonzero LLR");
    end
  endtask

  function automatic int keep_count();
    int c = 0;
    for (int k = 0; k < LANES; k++) if (tkeep[2*k]) c++;
    return c;
  endfunction

  task automatic close_rx(input bit whole);
    if (whole) delivered_whole++;
    else delivered_cut++;
    rx_truncated = !whole;
    rx_open = 0;
    if (rx_sf >= 0) begin
      for (int i = 0; i <= rx_sf; i++) void'(expected.pop_front());
      rx_sf = -1;
    end
  endtask

  // One accepted beat.
  task automatic score_beat();
    int count = keep_count();
    int first_of;
    beats_accepted++;
    check_beat_format(count);
    if (tuser[0]) begin
      check(!rx_open, "first beat while a superframe is open on the stream");
      // find the superframe: the oldest taken one whose first beat matches
      first_of = -1;
      for (int i = 0; i < expected.size(); i++) begin
        if (beat_matches(i, 0)) begin
          first_of = i;
          break;
        end
      end
      check(first_of >= 0, "first beat matches no superframe taken at the input");
      if (first_of > 0) skipped += first_of;
      if (rx_truncated || first_of > 0)
        check(tuser[1], "tuser[1] low after a truncated superframe");
      if (tuser[1])
        check(rx_truncated || first_of > 0 || cause_since_first,
              "tuser[1] high without a truncation");
      cause_since_first = 0;
      rx_sf = first_of;
      rx_beat = 0;
      rx_open = 1;
    end else begin
      check(!tuser[1], "tuser[1] on a beat that is not first");
      check(rx_open, $sformatf(
            "beat outside a superframe: tuser %b tlast %b count %0d", tuser, tlast, count));
    end
    if (!rx_open || rx_sf < 0) return;
    if (count == 0) begin
      // closing beat of an overflow
      check(tlast && !tuser[0], "empty beat that is not a closing beat");
      check(tdata == '0, "closing beat with data");
      close_rx(0);
      return;
    end
    check(beat_matches(rx_sf, rx_beat), $sformatf("beat %0d of a superframe differs", rx_beat));
    if (tlast) begin
      int total = rx_beat * LANES + count;
      check(
          expected[rx_sf].complete && total == expected[rx_sf].x.size() && total == PAYLOAD_PER_SF,
          $sformatf("superframe ended with %0d symbols", total));
      close_rx(1);
    end else begin
      check(count == LANES, "partial beat without tlast");
      rx_beat++;
    end
  endtask

  // AXI4-Stream rules, checked on the testbench side too
  logic prev_valid = 0;
  logic prev_ready = 0;
  logic [2*LANES*SLOT_W-1:0] prev_data;
  logic [3:0] prev_side;

  always @(negedge i_clk) begin
    if (!rst_n) begin
      check(!tvalid, "tvalid during reset");
      prev_valid = 0;
    end else begin
      if (prev_valid && !prev_ready)
        check(tvalid && tdata == prev_data && {tkeep[0], tlast, tuser} == prev_side,
              "presented beat changed before it was accepted");
      if (dp_rst_done) check(!tvalid, "tvalid in the datapath reset");
      if (tvalid && tready) score_beat();
      if (status.overflow) begin
        overflow_count++;
        cause_since_first = 1;
      end
      if (status.cut) begin
        cut_count++;
        cause_since_first = 1;
      end
      prev_valid = tvalid;
      prev_ready = tready;
      prev_data  = tdata;
      prev_side  = {tkeep[0], tlast, tuser};
    end
  end

  // Truncation record, as pdsp_csr keeps it
  always @(posedge i_clk) begin
    if (!rst_n) trunc_pending <= 0;
    else trunc_pending <= status.cut || status.overflow || (trunc_pending && !trunc_taken);
  end

  // FRAME SOURCE
  // A continuous superframe stream with bubbles at the line rate. The index of lane 0
  // runs on by LANES per valid beat.
  int rate_acc = 0;
  bit bubbles = 1;
  int next_index = 0;
  bit deliver = 1;  // keep for the current superframe
  bit deliver_next = 1;
  bit erase_rest = 0;  // lock lost: the rest of this superframe is erased
  int erase_permille = 20;

  function automatic frame_sym_t random_sym(input bit keep, input bit erased);
    frame_sym_t sym;
    sym.llr0 = llr_t'($urandom);
    sym.llr1 = llr_t'($urandom);
    if ($urandom % 16 == 0) sym.llr0 = -128;
    if ($urandom % 16 == 0) sym.llr1 = 127;
    sym.erase = erased || ($urandom % 1000 < erase_permille);
    sym.keep  = keep;
    if (!keep || sym.erase) begin
      sym.llr0 = 0;
      sym.llr1 = 0;
    end
    if (!keep) sym.erase = 0;
    return sym;
  endfunction

  // Drive one clock of input, after the rising edge.
  task automatic source_clock();
    bit valid;
    rate_acc += RATE_NUM;
    valid = !bubbles || rate_acc >= RATE_DEN;
    if (bubbles && valid) rate_acc -= RATE_DEN;
    if (!bubbles) rate_acc = 0;
    in_valid = valid;
    if (valid) begin
      in_index = sf_index_t'(next_index);
      for (int i = 0; i < LANES; i++) begin
        int s = (next_index + i) % SF_LEN;
        if (s == 0) begin
          deliver = deliver_next;
          erase_rest = 0;
        end
        in_x[i] = random_sym(deliver, erase_rest);
        in_y[i] = random_sym(deliver, erase_rest);
      end
      next_index = (next_index + LANES) % SF_LEN;
    end else begin
      in_index = sf_index_t'($urandom);
      for (int i = 0; i < LANES; i++) begin
        in_x[i] = frame_sym_t'($urandom);
        in_y[i] = frame_sym_t'($urandom);
      end
    end
    model_input();
  endtask

  // FEC SINK
  // Stalls are kept within 65 + 0.024 t of any window t, tracked in thousandths.
  longint stall_total = 0;  // 1000 * stalls - 24 * clocks
  longint stall_min = 0;
  int sink_mode = 0;  // 0 ready, 1 random within contract, 2 greedy, 3 stalled
  int random_stall_permille = 300;

  function automatic bit stall_allowed();
    return stall_total + 1000 - 24 <= 65000 + stall_min;
  endfunction

  task automatic sink_clock();
    bit stall;
    case (sink_mode)
      0: stall = 0;
      1: stall = stall_allowed() && ($urandom % 1000 < random_stall_permille);
      2: stall = stall_allowed();
      default: stall = 1;
    endcase
    tready = !stall;
    if (stall_total < stall_min) stall_min = stall_total;
    stall_total += (stall ? 1000 : 0) - 24;
    if (stall_total < stall_min) stall_min = stall_total;
  endtask


  // CLOCK LOOP
  // One process drives every clock, just after the rising edge. Scenarios run after it
  // and leave requests for the next clock.
  bit req_rst_n = 0;
  bit req_dp = 0;
  int req_index = -1;

  always @(posedge i_clk) begin
    #1;
    rst_n = req_rst_n;
    dp_rst_req = req_dp;
    if (req_index >= 0) begin
      next_index = req_index;
      deliver = 1;
      deliver_next = 1;
      req_index = -1;
    end
    source_clock();
    sink_clock();
  end

  task automatic run(input int clocks);
    repeat (clocks) begin
      @(posedge i_clk);
      #2;
    end
  endtask

  // Run until the input holds the start of a superframe (s = 128 in this beat).
  task automatic run_to_start();
    int guard = 0;
    forever begin
      run(1);
      if (in_valid && deliver && ((HDR_LEN - int'(in_index) + SF_LEN) % SF_LEN) < LANES) break;
      guard++;
      if (guard > 3 * SF_CLOCKS) $fatal(1, "no superframe start");
    end
  endtask

  task automatic drain();
    sink_mode = 0;
    deliver_next = 0;
    run(2 * SF_CLOCKS + 200);
    deliver_next = 1;
  endtask

  task automatic check_all_delivered(input string where);
    int open_left = 0;
    foreach (expected[i]) if (!expected[i].complete) open_left++;
    check(expected.size() == open_left, $sformatf(
          "%s: %0d superframes not delivered", where, expected.size() - open_left));
  endtask

  // Everything not yet accepted by the FEC is lost in a reset.
  task automatic lose_unaccepted();
    model_open = 0;
    expected.delete();
    rx_sf = -1;
    if (rx_open) begin
      rx_open = 0;
      rx_truncated = 1;
      delivered_cut++;
    end
  endtask

  // The next beat puts s = 128 in a random lane.
  function automatic int start_index();
    return (HDR_LEN - int'($urandom % LANES) + SF_LEN) % SF_LEN;
  endfunction

  // SCENARIOS
  task automatic scenario_lanes();
    // every start lane, the sink random within the contract
    for (int lane = 0; lane < LANES; lane++) begin
      // the frame moves its phase only between delivered superframes
      deliver_next = 0;
      while (deliver) run(1);
      next_index = (SF_LEN - lane) % SF_LEN;
      deliver_next = 1;
      sink_mode = (lane % 2) ? 1 : 0;
      run(SF_CLOCKS + 20 + $urandom % 50);
      // lock lost in mid-superframe: the remainder is delivered erased
      if (lane % 5 == 3) erase_rest = 1;
      run(SF_CLOCKS / 2);
    end
    drain();
    check_all_delivered("start lanes");
    check(overflow_count == 0, "overflow within the contract");
    if (LANES == 80) check(two_due > 0, "two beats never fell due");
    $display("start lanes: %0d whole superframes, %0d with two beats due", delivered_whole,
             two_due);
  endtask

  // Greedy stalls from just after the header, at several offsets.
  task automatic scenario_limit();
    int offsets[] = '{0, 1, 2, 5, 10, 40, 80, 120, 200};
    foreach (offsets[n]) begin
      sink_mode = 0;
      run_to_start();
      run(offsets[n]);
      sink_mode = 2;
      run(SF_CLOCKS + 60);
      sink_mode = 0;
      run(SF_CLOCKS);
    end
    drain();
    check_all_delivered("stall limit");
    check(overflow_count == 0, $sformatf("%0d overflows at the contract limit", overflow_count));
    $display("stall limit: %0d whole superframes", delivered_whole);
  endtask

  task automatic scenario_overflow();
    // one stall beyond the contract, then one long enough to lose a whole superframe
    run_to_start();
    run(SF_CLOCKS / 3);
    sink_mode = 3;
    run(DEPTH * 3);
    sink_mode = 1;
    run(3 * SF_CLOCKS);
    check(overflow_count > 0, "no overflow beyond the contract");
    sink_mode = 3;
    run(2 * SF_CLOCKS + 100);
    sink_mode = 0;
    run(3 * SF_CLOCKS);
    drain();
    check(skipped > 0, "no superframe was lost whole");
    check(delivered_cut >= 2, "overflow did not close superframes");
    $display("overflow: %0d overflows, %0d cut, %0d lost, %0d whole", overflow_count,
             delivered_cut, skipped, delivered_whole);
  endtask

  task automatic datapath_reset(input bit under_stall, input bit expect_cut);
    int cuts_before = cut_count;
    int wait_clocks = 0;
    if (under_stall) begin
      sink_mode = 3;
      while (!tvalid) run(1);
      run(5);
    end
    req_dp = 1;
    // the presented beat stays while the FEC stalls
    repeat (20) begin
      run(1);
      if (under_stall) check(!dp_rst_done && tvalid, "egress reset before its beat was taken");
    end
    sink_mode = 0;
    while (!dp_rst_done) begin
      run(1);
      wait_clocks++;
      if (wait_clocks > 10) $fatal(1, "egress never entered its reset");
    end
    lose_unaccepted();
    run(3 + $urandom % 5);
    check(cut_count == cuts_before + int'(expect_cut), $sformatf(
          "%0d cut pulses, expected %0d", cut_count - cuts_before, expect_cut));
    // release; the first clock after it takes a superframe start
    req_dp = 0;
    req_index = start_index();
    run(1);
    check(!dp_rst_done, "o_dp_rst_done high after the request fell");
  endtask

  task automatic system_reset();
    req_rst_n = 0;
    run(4);
    lose_unaccepted();
    rx_truncated = 0;
    cause_since_first = 0;
    req_rst_n = 1;
    req_index = start_index();
    run(1);
  endtask

  task automatic scenario_resets();
    // datapath reset in mid-traffic
    run_to_start();
    run(SF_CLOCKS / 2);
    datapath_reset(0, 1);
    run(SF_CLOCKS + 200);
    // datapath reset under stall
    run(SF_CLOCKS / 3);
    datapath_reset(1, 1);
    sink_mode = 1;
    run(2 * SF_CLOCKS);
    // datapath reset with nothing in flight: no cut
    drain();
    deliver_next = 0;
    datapath_reset(0, 0);
    run(2 * SF_CLOCKS);
    // system reset in mid-traffic and under stall
    run(SF_CLOCKS / 4);
    system_reset();
    run(SF_CLOCKS + 300);
    sink_mode = 3;
    run(40);
    system_reset();
    sink_mode = 1;
    run(2 * SF_CLOCKS);
    drain();
    check_all_delivered("resets");
    check(overflow_count == 0, "overflow in the reset test");
    $display("resets: %0d whole, %0d cut, %0d cut pulses", delivered_whole, delivered_cut,
             cut_count);
  endtask

  // MAIN
  string scenario;
  int watchdog_clocks;

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "lanes";
    if ($test$plusargs("nobubbles")) bubbles = 0;
    deliver_next = 0;
    run(4);
    req_rst_n = 1;
    run(3);
    deliver_next = 1;
    case (scenario)
      "lanes": scenario_lanes();
      "limit": scenario_limit();
      "overflow": scenario_overflow();
      "resets": scenario_resets();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase
    check(sf_started > 0 && delivered_whole > 0, "no superframe delivered");
    $display("checks %0d, errors %0d, beats %0d", checks, errors, beats_accepted);
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    watchdog_clocks = 200 * SF_CLOCKS + 100_000;
    repeat (watchdog_clocks) @(posedge i_clk);
    $fatal(1, "watchdog: no end after %0d clocks", watchdog_clocks);
  end

  // config changes at random times; the model takes the value at each start
  always @(posedge i_clk) if ($urandom % 3000 == 0) cfg.llr_shift <= 3'($urandom);

endmodule
