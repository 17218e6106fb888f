// Scoreboard self-test on synthetic streams with known rotations, erasures and gaps.
`timescale 1ps / 1ps
module tb_scoreboard;
  import pdsp_pkg::*;
  import pdsp_tb_pkg::*;

  localparam int LANES = 16;
  localparam int SUPERFRAMES = 4;
  localparam int TOTAL = SUPERFRAMES * SF_LEN;
  localparam logic signed [OLLR_W-1:0] LLR_ONE = 8;

  pdsp_scoreboard #(LANES) sb;
  byte unsigned turn[2][TOTAL];  // quadrants each symbol is turned by, by transmit position
  bit blank[2][TOTAL];  // erased
  int moved[2][TOTAL];  // each symbol carries the one sent this many positions later
  int cases;
  int wrong;

  // STIMULUS
  function automatic void start_case();
    sb = new();
    sb.collect = 1;
    sb.init(SUPERFRAMES);
    foreach (sb.tx[i]) sb.tx[i] = byte'($urandom_range(0, 3));
    foreach (turn[pol, i]) begin
      turn[pol][i]  = 0;
      blank[pol][i] = 0;
      moved[pol][i] = 0;
    end
  endfunction

  function automatic void rotate_span(int pol, longint first, longint last, int q);
    for (longint at = first; at <= last; at++) turn[pol][at] = byte'(q);
  endfunction

  function automatic void erase_span(int pol, longint first, longint last);
    for (longint at = first; at <= last; at++) blank[pol][at] = 1;
  endfunction

  // Symbol errors of random quadrant at the given rate, in parts per thousand.
  function automatic void add_noise(int per_mille);
    foreach (turn[pol, i])
    if ($urandom_range(0, 999) < per_mille) turn[pol][i] = byte'($urandom_range(1, 3));
  endfunction

  // Bits sent at the moved position, or at the symbol's own where that holds no payload.
  function automatic byte unsigned sent(int pol, longint at);
    longint source;
    source = at + moved[pol][at];
    if (sb.payload_p[source%SF_LEN] < 0) source = at;
    return sb.tx_bits(int'(source / SF_LEN), pol, sb.payload_p[source%SF_LEN]);
  endfunction

  // Delivers superframe sf as the stream carries it, with payload symbols dropped from
  // its end when short is set.
  function automatic void deliver(int sf, bit flag = 0, int short = 0);
    logic [2*LANES*SLOT_W-1:0] data;
    logic [2*LANES*2-1:0] keep;
    logic [SLOT_W-1:0] slot;
    byte unsigned bits;
    longint at;
    int p;
    int last_p;
    int k;
    bit first;
    last_p = PAYLOAD_PER_SF - short;
    p = 0;
    first = 1;
    while (p < last_p) begin
      data = '0;
      keep = '0;
      for (k = 0; k < LANES && p + k < last_p; k++) begin
        at = longint'(sf) * SF_LEN + sb.payload_s[p+k];
        for (int pol = 0; pol < 2; pol++) begin
          slot = '0;
          if (blank[pol][at]) slot[SLOT_ERASE_BIT] = 1'b1;
          else begin
            bits = sb.rotate(sent(pol, at), turn[pol][at]);
            slot[SLOT_LLR0_LSB+:OLLR_W] = bits[0] ? -LLR_ONE : LLR_ONE;
            slot[SLOT_LLR1_LSB+:OLLR_W] = bits[1] ? -LLR_ONE : LLR_ONE;
          end
          data[(pol*LANES+k)*SLOT_W+:SLOT_W] = slot;
          keep[2*(pol*LANES+k)+:2] = 2'b11;
        end
      end
      p += k;
      sb.now++;
      sb.beat(data, keep, p == last_p, {first && flag, first});
      first = 0;
    end
  endfunction

  function automatic void idle(int clocks);
    sb.now += clocks;
  endfunction

  // Data of a stretch sent d positions later, a test bug on a copy of the stream.
  function automatic void shift_span(int pol, longint first, longint last, int d);
    for (longint at = first; at <= last; at++) moved[pol][at] = d;
  endfunction

  // Random data in place of the symbols sent.
  function automatic void garble_span(int pol, longint first, longint last);
    for (longint at = first; at <= last; at++) turn[pol][at] = byte'($urandom_range(0, 3));
  endfunction

  // CHECKING
  function automatic bit contains(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
    if (text.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  // Failures, wrong runs, runs past the limit, the first event's outcome (-1 for none),
  // misses outside every span, and a part of the first event's miss cause. A count of -1
  // asks for at least one, because random data can split a run.
  function automatic bit count_is(int got, int want);
    return want < 0 ? got > 0 : got == want;
  endfunction

  function automatic void expect_result(string name, int failures, int runs, int long_runs,
                                        int outcome = -1, int receiver = 0, string cause = "");
    bit ok;
    string given;
    sb.finish();
    given = sb.event_miss_cause.size() ? sb.event_miss_cause[0] : "";
    ok = count_is(sb.failures, failures) && count_is(sb.runs, runs) && sb.long_runs == long_runs &&
        count_is(sb.receiver_slips, receiver) && contains(given, cause);
    if (outcome >= 0) ok = ok && sb.event_outcome.size() != 0 && sb.event_outcome[0] == outcome;
    cases++;
    $display(
        "case %-28s %0d failures (%0d expected), %0d runs (%0d), %0d long (%0d), outcome %0d (%0d), %0d receiver misses (%0d), cause \"%s\": %s",
        name, sb.failures, failures, sb.runs, runs, sb.long_runs, long_runs,
        sb.event_outcome.size() ? sb.event_outcome[0] : -1, outcome, sb.receiver_slips, receiver,
        given, ok ? "as expected" : "WRONG");
    if (!ok) wrong++;
  endfunction

  // Transmit position of payload symbol p of superframe sf.
  function automatic longint position(int sf, int p);
    return longint'(sf) * SF_LEN + sb.payload_s[p];
  endfunction

  function automatic void deliver_all(int count = 3);
    for (int sf = 0; sf < count; sf++) deliver(sf);
  endfunction

  // CASES
  initial begin
    longint event_at;
    longint pilot1;
    longint pilot2;
    longint first;
    longint on_pilot;
    static int shifts[3] = '{1, 2, 5};
    process::self().srandom(11);
    event_at = 1 * SF_LEN + 64 * 300 + 17;
    pilot1 = (event_at / 64) * 64 + 63;
    pilot2 = pilot1 + 64;
    sb = new();
    first = position(2, 5000);

    // clean copies of the stream, without and with symbol errors at 1e-2
    start_case();
    sb.add_event(int'(event_at), "slip");
    deliver_all();
    expect_result("clean copy", 0, 0, 0, 1);
    start_case();
    add_noise(10);
    sb.add_event(int'(event_at), "slip");
    deliver_all();
    expect_result("noise", 0, 0, 0, 1);
    cases++;
    if (sb.garbled_at.size() != 0) begin
      $display("case noise garbled %0d intervals: WRONG", sb.garbled_at.size());
      wrong++;
    end

    // slip corrected with a localized erasure, and flagged by an erasure past its P2
    start_case();
    sb.add_event(int'(event_at), "slip");
    erase_span(0, event_at - 8, event_at + 8);
    erase_span(1, event_at - 8, event_at + 8);
    deliver_all();
    expect_result("localized erasure", 0, 0, 0, 1);
    start_case();
    sb.add_event(int'(event_at), "slip");
    erase_span(0, event_at, pilot2 + 64);
    deliver_all();
    expect_result("erased past P2", 0, 0, 0, 2);

    // a slip left rotated up to its first pilot is missed, though the pilot turns it back
    start_case();
    sb.add_event(int'(event_at), "slip");
    rotate_span(0, event_at, pilot1, 1);
    rotate_span(1, event_at, pilot1, 1);
    deliver_all();
    expect_result("rotated to the first pilot", 1, 2, 0, 3, 0, "X rotated by 1");

    // a slip on a pilot corrected from 26 symbols ahead of it
    start_case();
    on_pilot = 1 * SF_LEN + 64 * 400 + 63;
    sb.add_event(int'(on_pilot), "slip");
    rotate_span(1, on_pilot - 26, on_pilot - 1, 3);
    deliver_all();
    expect_result("early on a pilot", 1, 1, 0, 3, 0, "Y rotated by 3");

    // the data of 48 symbols after the first pilot sent 1, 2 and 5 positions later
    foreach (shifts[i]) begin
      start_case();
      sb.add_event(int'(event_at), "tx step");
      shift_span(0, pilot1 + 1, pilot1 + 48, shifts[i]);
      deliver_all();
      expect_result($sformatf("shifted by %0d", shifts[i]), 1, -1, 0, 3, 0, $sformatf(
                    "sent %0d positions later", shifts[i]));
    end

    // random data for 40 symbols of the span
    start_case();
    sb.add_event(int'(event_at), "lo step", 20);
    garble_span(1, event_at + 5, event_at + 44);
    deliver_all();
    expect_result("garbled", 1, -1, 0, 3, 0, "Y garbled");

    // data moved by 2 for a whole interval after P2, outside the span: a miss of the
    // receiver, which fails where the test allows no wrong run
    start_case();
    sb.add_event(int'(event_at), "slip");
    shift_span(0, pilot2 + 1, pilot2 + 64, 2);
    deliver_all();
    expect_result("moved outside the span", 0, -1, 0, 1, -1);
    start_case();
    sb.add_event(int'(event_at), "slip");
    sb.rotation_free_from = event_at;
    shift_span(0, pilot2 + 1, pilot2 + 64, 2);
    deliver_all();
    expect_result("moved, wrong runs barred", -1, -1, 0, 1, -1);

    // a laser step's span runs two intervals past the symbol where the estimate holds
    start_case();
    sb.add_event(int'(event_at), "tx step");
    sb.set_settled(0, event_at + 5000);
    rotate_span(0, event_at + 3000, event_at + 3029, 2);
    deliver_all();
    expect_result("step not settled", 1, 1, 0, 3, 0, "X rotated by 2");
    start_case();
    sb.add_event(int'(event_at), "tx step");
    sb.set_settled(0, event_at + 1000);
    rotate_span(0, event_at + 3000, event_at + 3029, 2);
    deliver_all();
    expect_result("step settled", 0, 1, 0, 1, 1);
    start_case();
    sb.add_event(int'(event_at), "tx step");
    sb.set_settled(0, event_at + 5000);
    erase_span(1, event_at + 4000, event_at + 4300);
    deliver_all();
    expect_result("step flagged late", 0, 0, 0, 2);

    // an event in the last interval of a superframe is judged on the first payload
    // interval after the next header
    start_case();
    event_at = 2 * SF_LEN - 30;
    sb.add_event(int'(event_at), "slip");
    deliver_all();
    expect_result("last interval", 0, 0, 0, 1);
    start_case();
    sb.add_event(int'(event_at), "slip");
    deliver_all(2);
    expect_result("next superframe absent", 0, 0, 0, 2);
    start_case();
    sb.add_event(int'(event_at), "slip");
    erase_span(1, event_at, 2 * SF_LEN + 130);
    deliver_all();
    expect_result("erased through the header", 0, 0, 0, 2);
    start_case();
    sb.add_event(int'(event_at), "slip");
    erase_span(1, 2 * SF_LEN + 130, 2 * SF_LEN + 130);
    deliver_all();
    expect_result("erased after the header", 0, 0, 0, 1);

    // a rotation just ahead of a spread step belongs to the step, not to the slip before
    start_case();
    event_at = 1 * SF_LEN + 64 * 300 + 17;
    sb.add_event(int'(event_at), "slip");
    sb.add_event(int'(event_at) + 2000, "lo step", 105);
    rotate_span(0, event_at + 2000 - 28, event_at + 2000 + 11, 1);
    deliver_all();
    sb.finish();
    cases++;
    if (sb.failures != 1 || sb.runs != 1 || sb.event_outcome[0] != 1 || sb.event_outcome[1] != 3) begin
      $display("case spread step: %0d failures, %0d runs, outcomes %0d and %0d: WRONG",
               sb.failures, sb.runs, sb.event_outcome[0], sb.event_outcome[1]);
      wrong++;
    end else $display("case spread step: as expected");

    // receiver slips without an event, exactly at and just past the limit of 128 symbols
    start_case();
    rotate_span(0, first, first + 127, 1);
    deliver_all();
    expect_result("run of 128", 0, 1, 0, -1, 1);
    start_case();
    rotate_span(0, first, first + 128, 1);
    deliver_all();
    expect_result("run of 129", 1, 1, 1, -1, 1);

    // 6 of every 8 symbols wrong form a run, 5 of every 8 do not (40 symbols, no pilot)
    start_case();
    for (longint at = first; at < first + 40; at++) if ((at - first) % 8 < 6) turn[0][at] = 1;
    deliver_all();
    expect_result("six of eight", 0, 1, 0, -1, 1);
    start_case();
    for (longint at = first; at < first + 40; at++) if ((at - first) % 8 < 5) turn[0][at] = 1;
    deliver_all();
    expect_result("five of eight", 0, 0, 0);

    // a run across 30 erased symbols stays one run, 130 symbols long
    start_case();
    rotate_span(1, first, first + 49, 2);
    erase_span(1, first + 50, first + 79);
    rotate_span(1, first + 80, first + 129, 2);
    deliver_all();
    expect_result("across erasures", 1, 1, 1, -1, 1);

    // a run through a header, 181 symbols long
    start_case();
    rotate_span(0, 2 * SF_LEN - 40, 2 * SF_LEN + 140, 1);
    deliver_all();
    expect_result("across a header", 1, 1, 1, -1, 1);

    // gap after a lock loss reported during the last superframe delivered
    start_case();
    deliver(0);
    deliver(1);
    idle(200);
    sb.note_lock_loss();
    idle(9000);
    deliver(3);
    expect_result("gap after a loss", 0, 0, 0);

    // the same loss reported while superframe 1 still left the buffer
    start_case();
    deliver(0);
    sb.now -= 300;
    sb.note_lock_loss();
    sb.now += 300;
    deliver(1);
    idle(9000);
    deliver(3);
    expect_result("loss just before", 0, 0, 0);

    // gaps with no loss, or with a loss long before, are failures
    start_case();
    deliver(0);
    deliver(1);
    idle(9000);
    deliver(3);
    expect_result("gap without loss", 1, 0, 0);
    start_case();
    sb.note_lock_loss();
    idle(5000);
    deliver(0);
    deliver(1);
    idle(9000);
    deliver(3);
    expect_result("gap after old loss", 1, 0, 0);

    // a mostly erased superframe of noise matches no transmitted one and counts on
    start_case();
    for (longint at = 3 * SF_LEN; at < 4 * SF_LEN; at++) begin
      turn[0][at]  = byte'($urandom_range(0, 3));
      turn[1][at]  = byte'($urandom_range(0, 3));
      blank[0][at] = at % 256 != 0;
      blank[1][at] = at % 256 != 0;
    end
    deliver(0);
    deliver(1);
    deliver(3);
    expect_result("noise superframe", 0, 0, 0);
    if (sb.last_tx != 2) begin
      $display("case noise superframe scored as superframe %0d, not 2: WRONG", sb.last_tx);
      wrong++;
    end

    // truncation flag and count
    start_case();
    deliver(0);
    deliver(1, 1);
    expect_result("flag with no loss", 1, 0, 0);
    start_case();
    deliver(0, 0, 1);
    expect_result("short superframe", 1, 0, 0);

    $display("%0d of %0d cases as expected", cases - wrong, cases);
    if (wrong != 0) $fatal(1, "%0d scoreboard cases came out wrong", wrong);
    $display("TEST PASSED");
    $finish;
  end

endmodule
