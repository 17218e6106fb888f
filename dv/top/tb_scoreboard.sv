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

  // CHECKING
  function automatic void expect_result(string name, int failures, int runs, int long_runs,
                                        int outcome = -1);
    bit ok;
    sb.finish();
    ok = sb.failures == failures && sb.runs == runs && sb.long_runs == long_runs;
    if (outcome >= 0) ok = ok && sb.event_outcome.size() == 1 && sb.event_outcome[0] == outcome;
    cases++;
    $display(
        "case %-24s %0d failures (%0d expected), %0d runs (%0d), %0d long (%0d), outcome %0d (%0d): %s",
        name, sb.failures, failures, sb.runs, runs, sb.long_runs, long_runs,
        sb.event_outcome.size() ? sb.event_outcome[0] : -1, outcome, ok ? "as expected" : "WRONG");
    if (!ok) wrong++;
  endfunction

  // Receiver slips found by the last expect_result, and the cause given for a miss.
  function automatic void expect_slips(string name, int slips, int flagged, int charged,
                                       string cause = "");
    bit ok;
    string given;
    given = sb.event_miss_cause.size() ? sb.event_miss_cause[0] : "";
    ok = sb.receiver_slips == slips && sb.receiver_slips_flagged == flagged &&
        sb.receiver_slips_charged == charged && given.substr(0, cause.len() - 1) == cause;
    cases++;
    $display(
        "case %-24s %0d receiver slips (%0d expected), %0d flagged (%0d), %0d charged (%0d), cause \"%s\": %s",
        name, sb.receiver_slips, slips, sb.receiver_slips_flagged, flagged,
        sb.receiver_slips_charged, charged, given, ok ? "as expected" : "WRONG");
    if (!ok) wrong++;
  endfunction

  function automatic bit contains(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
    if (text.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  // Transmit position of payload symbol p of superframe sf.
  function automatic longint position(int sf, int p);
    return longint'(sf) * SF_LEN + sb.payload_s[p];
  endfunction

  // CASES
  initial begin
    longint event_at;
    longint pilot2;
    longint first;
    bit named;
    process::self().srandom(11);

    // clean stream with symbol errors at 1e-2 and an event it leaves alone
    start_case();
    add_noise(10);
    event_at = 1 * SF_LEN + 64 * 300 + 17;
    sb.add_event(int'(event_at), "slip");
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("noise", 0, 0, 0, 1);
    cases++;
    if (sb.garbled_at.size() != 0) begin
      $display("case noise garbled %0d intervals: WRONG", sb.garbled_at.size());
      wrong++;
    end

    // slip turned back at its first pilot, both polarizations
    start_case();
    event_at = 1 * SF_LEN + 64 * 300 + 17;
    sb.add_event(int'(event_at), "slip");
    rotate_span(0, event_at, (event_at / 64) * 64 + 63, 1);
    rotate_span(1, event_at, (event_at / 64) * 64 + 63, 1);
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("corrected", 0, 2, 0, 1);

    // rotated to the first pilot, the two intervals after it erased
    start_case();
    sb.add_event(int'(event_at), "slip");
    rotate_span(0, event_at, (event_at / 64) * 64 + 63, 3);
    erase_span(0, (event_at / 64) * 64 + 64, (event_at / 64) * 64 + 191);
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("flagged", 0, 1, 0, 2);

    // 60 rotated symbols after the second pilot: a miss, though the run is short
    start_case();
    sb.add_event(int'(event_at), "tx step");
    pilot2 = (event_at / 64) * 64 + 127;
    rotate_span(1, pilot2 + 1, pilot2 + 60, 2);
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("missed", 1, 1, 0, 3);
    expect_slips("missed by a receiver slip", 1, 0, 1, "receiver slip on Y by 2");

    // data of the interval after the second pilot sent two positions later: garbled, a miss
    start_case();
    sb.add_event(int'(event_at), "lo step");
    for (longint at = pilot2 + 1; at <= pilot2 + 64; at++) moved[0][at] = 2;
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    sb.finish();
    cases++;
    if (sb.failures != 1 || sb.event_outcome[0] != 3 || sb.garbled_at.size() != 1 ||
        !contains(sb.event_miss_cause[0], "garbled interval on X") ||
        !contains(sb.event_miss_cause[0], "sent 2 positions later")) begin
      $display("case garbled after: %0d failures, outcome %0d, %0d garbled, cause \"%s\": WRONG",
               sb.failures, sb.event_outcome[0], sb.garbled_at.size(), sb.event_miss_cause[0]);
      wrong++;
    end else $display("case garbled after: cause \"%s\": as expected", sb.event_miss_cause[0]);

    // the event's own rotation runs ten symbols past its second pilot
    start_case();
    event_at = 1 * SF_LEN + 64 * 300 + 50;
    sb.add_event(int'(event_at), "slip");
    rotate_span(0, event_at, pilot2 + 10, 1);
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("own rotation past", 1, 1, 0, 3);
    expect_slips("own rotation past", 0, 0, 0, "its own rotation");
    event_at = 1 * SF_LEN + 64 * 300 + 17;

    // corrected at its first pilot, but ten symbols erased after the second pilot
    start_case();
    sb.add_event(int'(event_at), "slip");
    rotate_span(0, event_at, (event_at / 64) * 64 + 63, 1);
    erase_span(0, pilot2 + 20, pilot2 + 29);
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("partly erased after", 0, 1, 0, 2);

    // an event in the last interval of a superframe is judged on the first payload
    // interval after the next header, which must have been delivered
    start_case();
    event_at = 2 * SF_LEN - 30;
    sb.add_event(int'(event_at), "slip");
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("last interval", 0, 0, 0, 1);
    start_case();
    sb.add_event(int'(event_at), "slip");
    for (int sf = 0; sf < 2; sf++) deliver(sf);
    expect_result("next superframe absent", 0, 0, 0, 2);
    start_case();
    sb.add_event(int'(event_at), "slip");
    erase_span(1, 2 * SF_LEN + 130, 2 * SF_LEN + 130);
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("erased after the header", 0, 0, 0, 2);

    // a rotation just ahead of a spread step belongs to the step, not to the slip before
    start_case();
    event_at = 1 * SF_LEN + 64 * 300 + 17;
    sb.add_event(int'(event_at), "slip");
    sb.add_event(int'(event_at) + 2000, "lo step", 105);
    rotate_span(0, event_at + 2000 - 28, event_at + 2000 + 11, 1);
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    sb.finish();
    cases++;
    if (sb.failures != 0 || sb.runs != 1 || sb.event_outcome[0] != 1 || sb.event_outcome[1] != 1) begin
      $display("case spread step: %0d failures, %0d runs, outcomes %0d and %0d: WRONG",
               sb.failures, sb.runs, sb.event_outcome[0], sb.event_outcome[1]);
      wrong++;
    end else $display("case spread step: as expected");

    // receiver slips without an event, exactly at and just past the limit of 128 symbols
    start_case();
    first = position(2, 5000);
    rotate_span(0, first, first + 127, 1);
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("run of 128", 0, 1, 0);
    start_case();
    rotate_span(0, first, first + 128, 1);
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("run of 129", 1, 1, 1);

    // receiver slips of 40 symbols with no event, one corrected and one with the rest of its
    // interval and the next erased
    start_case();
    rotate_span(1, first, first + 39, 1);
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("receiver slip", 0, 1, 0);
    expect_slips("receiver slip", 1, 0, 0);
    start_case();
    rotate_span(0, first, first + 39, 3);
    erase_span(0, first + 40, first + 139);
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("flagged receiver slip", 0, 1, 0);
    expect_slips("flagged receiver slip", 1, 1, 0);

    // 6 of every 8 symbols rotated form a run, 5 of every 8 do not (40 symbols, no pilot)
    start_case();
    for (longint at = first; at < first + 40; at++) if ((at - first) % 8 < 6) turn[0][at] = 1;
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("six of eight", 0, 1, 0);
    start_case();
    for (longint at = first; at < first + 40; at++) if ((at - first) % 8 < 5) turn[0][at] = 1;
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("five of eight", 0, 0, 0);

    // data moved by three positions over three intervals, sent so that 40 of its symbols
    // read as a turn of one quadrant, forms a run whose text names the move, as does any
    // run that the moved data forms by chance
    start_case();
    for (longint at = first - 64; at < first + 128; at++) moved[1][at] = 3;
    for (longint at = first; at < first + 40; at++) begin
      if (sb.payload_p[at%SF_LEN] >= 0 && sb.payload_p[(at+3)%SF_LEN] >= 0)
        sb.tx[sb.slot(2, 1, sb.payload_p[(at+3)%SF_LEN])] =
            sb.rotate(sb.tx[sb.slot(2, 1, sb.payload_p[at%SF_LEN])], 1);
    end
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    sb.finish();
    named = sb.runs != 0 && sb.run_first[0] >= first - 8 && sb.run_first[0] <= first + 8;
    foreach (sb.run_first[r]) named = named && contains(sb.run_text(r), "sent 3 positions later");
    cases++;
    if (sb.failures != 0 || !named) begin
      $display("case moved data: %0d failures, %0d runs, first \"%s\": WRONG", sb.failures, sb.runs,
               sb.runs ? sb.run_text(0) : "");
      wrong++;
    end else $display("case moved data: %0d runs, first %s: as expected", sb.runs, sb.run_text(0));

    // a run across 30 erased symbols stays one run, 130 symbols long
    start_case();
    rotate_span(1, first, first + 49, 2);
    erase_span(1, first + 50, first + 79);
    rotate_span(1, first + 80, first + 129, 2);
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("across erasures", 1, 1, 1);

    // a run through a header, 181 symbols long
    start_case();
    rotate_span(0, 2 * SF_LEN - 40, 2 * SF_LEN + 140, 1);
    for (int sf = 0; sf < 3; sf++) deliver(sf);
    expect_result("across a header", 1, 1, 1);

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
