// Frame unit test against a transmitter and channel model and a reference of the slip rules.
module tb_frame;
  import pdsp_pkg::*;

  parameter int LANES = 16;

  localparam int SF = 65536;
  localparam int DELAY = (LANES + 190) / LANES + 6 > 55 ? (LANES + 190) / LANES + 6 : 55;
  localparam int REFS = SF / 64;
  localparam int REACH = DELAY - 3;  // beats a rising step mark erases ahead of itself
  // a turn long enough for a flag REACH beats late and 60 beats of flicker after it
  // and one quadrant of net turn at its end at every lane count
  localparam int ALIAS_SYMBOLS = (REACH + 70) * LANES > 3001 ? (REACH + 70) * LANES + 1 : 3001;
  localparam int RELOCK = 1024 + 5 * LANES;  // symbols from a move to its last erasure

  // TRANSMITTER AND CHANNEL
  class channel;
    int start0;  // tx count of the first s = 0
    int skew[2];  // per output, symbols
    bit swap;  // output p carries tx p ^ swap
    bit same;  // both outputs carry tx X
    int rel_thresh;
    bit [1:0] known[2][HDR_LEN+PILOTS_PER_SF];

    int slip_k[$];
    int slip_c[$];
    int slip_d[$];
    int slip_rel[$];  // rel of each slip, 2 when not given
    int weak_k[$];  // placed weak symbols
    int weak_c[$];
    int weak_rel[$];
    int perr_k[$];
    int perr_c[$];
    int perr_d[$];
    int weak_from;  // isolated weak_count symbols from this tx count on
    int alias_c0;
    int alias_c1;
    int garble_lo;  // global positions whose symbols mix two responses
    int garble_hi;
    int garble_more[$];  // first of nine more such positions for each later move
    int corrupt_sf[$];
    int jump_t[$];
    int jump_j[$];
    int flag_t[$];
    int flag_lo[$];  // every beat from flag_lo to flag_hi - 1 flagged
    int flag_hi[$];

    function new();
      int seed[2];
      seed[0] = 'h6E01;
      seed[1] = 'h5EED;
      alias_c0 = -1;
      alias_c1 = -1;
      garble_lo = 0;
      garble_hi = 0;
      rel_thresh = 40;
      for (int k = 0; k < 2; k++) begin
        bit [14:0] state;
        state = seed[k][14:0];
        for (int j = 0; j < HDR_LEN + PILOTS_PER_SF; j++) begin
          bit b0, b1;
          b0 = state[14];
          state = {state[13:0], state[14] ^ state[13]};
          b1 = state[14];
          state = {state[13:0], state[14] ^ state[13]};
          known[k][j] = {b1, b0};
        end
      end
    endfunction

    function int hash(int k, int c, int salt);
      bit [31:0] h;
      h = c * 32'h9E37_79B1 + k * 32'h85EB_CA77 + salt * 32'hC2B2_AE3D;
      h = h ^ (h >> 15);
      h = h * 32'h2C1B_3C6D;
      h = h ^ (h >> 12);
      h = h * 32'h297A_2D39;
      h = h ^ (h >> 15);
      return int'(h & 32'h7FFF_FFFF);
    endfunction

    function int sf_pos(int c);
      int d;
      d = c - start0;
      return ((d % SF) + SF) % SF;
    endfunction

    function int sf_num(int c);
      int d;
      d = c - start0;
      return (d >= 0) ? d / SF : -((-d + SF - 1) / SF);
    endfunction

    function int sf_start(int n);
      return start0 + n * SF;
    endfunction

    function bit is_payload(int s);
      return s >= HDR_LEN && s % 64 != 63;
    endfunction

    function bit [1:0] tx_bits(int k, int c);
      int s;
      s = sf_pos(c);
      if (s < HDR_LEN) begin
        // a corrupted header keeps its two reference symbols
        foreach (corrupt_sf[j])
        if (corrupt_sf[j] == sf_num(c) && s % 64 != 63) return 2'(hash(k, c, 1));
        return known[k][s];
      end
      if (s % 64 == 63) return known[k][HDR_LEN+(s-HDR_LEN)/64];
      return 2'(hash(k, c, 1));
    endfunction

    function void tx_llr(int k, int c, output int llr0, output int llr1);
      bit [1:0] bits;
      bits = tx_bits(k, c);
      llr0 = 20 + hash(k, c, 2) % 100;
      llr1 = 20 + hash(k, c, 3) % 100;
      if (bits[0]) llr0 = -llr0;
      if (bits[1]) llr1 = -llr1;
    endfunction

    function int rotation(int k, int c);
      int r;
      r = 0;
      foreach (slip_c[j]) if (slip_k[j] == k && c >= slip_c[j]) r += slip_d[j];
      foreach (perr_c[j]) if (perr_k[j] == k && c == perr_c[j]) r += perr_d[j];
      if (alias_c0 >= 0 && c >= alias_c0) r += ((c < alias_c1) ? c : alias_c1) - alias_c0;
      return ((r % 4) + 4) % 4;
    endfunction

    function int shift(int t);
      int j;
      j = 0;
      foreach (jump_t[n]) if (t >= jump_t[n]) j += jump_j[n];
      return j;
    endfunction

    // Transmit coordinate of the symbol at global position t on output p
    function int tx_count(int p, int t);
      return t - skew[p] + shift(t);
    endfunction

    function void rel_jump(int k, int c, output int rel, output bit jump);
      rel  = rel_thresh + 10 + hash(k, c, 4) % (246 - rel_thresh);
      jump = 1'b0;
      if (c >= weak_from && hash(k, c, 6) % 1000 == 0) rel = 5 + hash(k, c, 5) % 10;
      foreach (weak_c[j]) if (weak_k[j] == k && weak_c[j] == c) rel = weak_rel[j];
      foreach (slip_c[j]) begin
        if (slip_k[j] == k && slip_c[j] == c) begin
          rel  = (j < slip_rel.size()) ? slip_rel[j] : 2;
          jump = 1'b1;
        end
      end
    endfunction

    // Symbol seen on output p at global position t, LLRs turned by +90 degrees per quadrant
    function soft_sym_t rx(int p, int t);
      soft_sym_t sym;
      int k, c, llr0, llr1, rel, r;
      bit jump;
      bit garbled;
      garbled = 1'b0;
      k = same ? 0 : p ^ int'(swap);
      c = tx_count(p, t);
      tx_llr(k, c, llr0, llr1);
      r = rotation(k, c);
      for (int n = 0; n < r; n++) begin
        int held;
        held = llr0;
        llr0 = -llr1;
        llr1 = held;
      end
      rel_jump(k, c, rel, jump);
      foreach (garble_more[j]) if (t >= garble_more[j] && t < garble_more[j] + 9) garbled = 1'b1;
      if (garbled || (t >= garble_lo && t < garble_hi)) begin
        llr0 = hash(p, t, 9) % 200 - 100;
        llr1 = hash(p, t, 10) % 200 - 100;
      end
      sym.llr0 = llr_t'(llr0);
      sym.llr1 = llr_t'(llr1);
      sym.dec  = {llr1 < 0, llr0 < 0};
      sym.rel  = rel_t'(rel);
      sym.jump = jump;
      return sym;
    endfunction

    function bit flagged(int t0, int t1);
      foreach (flag_t[j]) if (flag_t[j] >= t0 && flag_t[j] < t1) return 1'b1;
      foreach (flag_lo[j]) if (flag_lo[j] < t1 && flag_hi[j] > t0) return 1'b1;
      return 1'b0;
    endfunction

    // A symbol of tx count c is marked when the input beat of either output that carries it
    // was flagged.
    function bit marked(int c);
      for (int p = 0; p < 2; p++) begin
        int t;
        t = c + skew[p];
        t = t - ((t % LANES) + LANES) % LANES;
        if (flagged(t, t + LANES)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Header of superframe n found on both outputs at its own position
    function bit header_found(int n, int thresh);
      for (int p = 0; p < 2; p++) begin
        int k, count[4], best;
        k = same ? 0 : p ^ int'(swap);
        count = '{0, 0, 0, 0};
        for (int j = 0; j < HDR_LEN; j++) begin
          soft_sym_t sym;
          bit [1:0] known_bits;
          int q_rx, q_known;
          sym = rx(p, sf_start(n) + j + skew[p]);
          known_bits = known[k][j];
          q_rx = {sym.dec[1], sym.dec[1] ^ sym.dec[0]};
          q_known = {known_bits[1], known_bits[1] ^ known_bits[0]};
          count[(q_rx-q_known+4)%4]++;
        end
        best = -HDR_LEN;
        for (int r = 0; r < 4; r++) begin
          if (count[r] - count[(r+2)%4] > best) best = count[r] - count[(r+2)%4];
        end
        if (best < thresh) return 1'b0;
      end
      return 1'b1;
    endfunction

    function int max_skew();
      return (skew[0] > skew[1]) ? skew[0] : skew[1];
    endfunction
  endclass

  // SLIP RULE REFERENCE
  // Runs the interval decisions of the specification on the channel's own symbols, in
  // transmit coordinates, and keeps the expected erasure and correction per symbol.
  class slip_reference;
    channel chan;
    int first_c;
    int count;
    int erase_half;
    int loc_margin;
    int count_from;
    int count_to;
    int slip_at[2][$];  // reference of each decision with a change
    int rise_at[$];  // first symbol of each aligned beat with a rising step mark
    int erase_at[2][$];  // reference of each decision erasing its interval whole
    bit exp_erase[2][];
    byte exp_rot[2][];
    bit header_missed[int];  // superframe erased whole for its own missed header

    function new(channel chan, int first_c, int count, int erase_half, int loc_margin,
                 int count_from, int count_to);
      this.chan = chan;
      this.first_c = first_c;
      this.count = count;
      this.erase_half = erase_half;
      this.loc_margin = loc_margin;
      this.count_from = count_from;
      this.count_to = count_to;
      for (int k = 0; k < 2; k++) begin
        exp_erase[k] = new[count];
        exp_rot[k]   = new[count];
      end
    endfunction

    function int quadrant(bit [1:0] bits);
      return {bits[1], bits[1] ^ bits[0]};
    endfunction

    // A missed header erases its superframe unless the references at s = 127 and 191
    // agree on both polarizations.
    function void run(int hdr_thresh);
      for (int n = chan.sf_num(first_c); n <= chan.sf_num(first_c + count); n++) begin
        bit agree;
        agree = 1'b1;
        for (int k = 0; k < 2; k++) begin
          int p, e[2];
          p = k ^ int'(chan.swap);
          for (int j = 0; j < 2; j++) begin
            soft_sym_t sym;
            int c;
            c = chan.sf_start(n) + 127 + 64 * j;
            sym = chan.rx(p, c + chan.skew[p]);
            e[j] = (quadrant(sym.dec) - quadrant(chan.known[k][ref_symbol(c)]) + 4) % 4;
          end
          if (e[0] != e[1]) agree = 1'b0;
        end
        header_missed[n] = !chan.header_found(n, hdr_thresh) && !agree;
      end
      for (int k = 0; k < 2; k++) begin
        int p;
        int accepted, last_err, erase_next;
        int prev_key, prev_off, prev_weak, prev_start, prev_runner;
        int before_start;
        bit have_before;
        bit before_weak;
        bit erase_was;
        bit tentative;
        bit hold;
        bit prev_marked;
        int run[2*FRAME_SHIFT_MAX+1];
        int offset_err[2*FRAME_SHIFT_MAX+1];
        bit doubt;
        int probation;
        int trust_start;  // first tx count that a doubt erases
        int home_before;
        bit change_1, change_2;
        int prev_tail;
        p = k ^ int'(chan.swap);
        doubt = 1'b0;
        probation = 0;
        trust_start = first_c;
        home_before = 0;
        change_1 = 1'b0;
        change_2 = 1'b0;
        prev_tail = 0;
        run = '{default: 0};
        offset_err = '{default: 0};
        accepted = -1;
        have_before = 1'b0;
        before_weak = 1'b0;
        erase_was = 1'b0;
        tentative = 1'b0;
        hold = 1'b0;
        prev_marked = 1'b0;
        slip_at[k].delete();
        erase_at[k].delete();
        for (int start = first_c; start + 64 <= first_c + count; start += 64) begin
          int key, off, weak_count, err, runner, tail;
          bit marked, head, garbled, change;
          soft_sym_t sym;
          tail = 0;
          head = 1'b0;
          key = 1 << 30;
          off = 0;
          weak_count = 0;
          runner = 255;
          marked = 1'b0;
          for (int j = 0; j < 64; j++) begin
            int this_key;
            if (chan.marked(start + j)) marked = 1'b1;
            sym = chan.rx(p, start + j + chan.skew[p]);
            this_key = int'(sym.rel) * 2 + (sym.jump ? 0 : 1);
            if (this_key < key) begin
              if (key != 1 << 30 && key / 2 < runner) runner = key / 2;
              key = this_key;
              off = j;
            end else if (int'(sym.rel) < runner) begin
              runner = int'(sym.rel);
            end
            if (int'(sym.rel) < chan.rel_thresh) weak_count++;
            if (sym.jump && j >= 64 - 5) tail++;
            if (sym.jump && j < 5) head = 1'b1;
          end
          err = (quadrant(sym.dec) - quadrant(chan.known[k][ref_symbol(start+63)]) + 4) % 4;
          // three home references that no single event explains
          change = err != offset_err[FRAME_SHIFT_MAX];
          garbled = change && change_1 && (change_2 || err != home_before);
          home_before = offset_err[FRAME_SHIFT_MAX];
          change_2 = change_1;
          change_1 = change;
          // errors at the offsets around the reference and their runs
          for (int o = 0; o <= 2 * FRAME_SHIFT_MAX; o++) begin
            int e;
            soft_sym_t near;
            near = chan.rx(p, start + 63 + o - FRAME_SHIFT_MAX + chan.skew[p]);
            e = (quadrant(near.dec) - quadrant(chan.known[k][ref_symbol(start+63)]) + 4) % 4;
            run[o] = (e != offset_err[o]) ? 0 : (run[o] < 15) ? run[o] + 1 : 15;
            offset_err[o] = e;
          end
          if (accepted < 0) begin
            accepted   = err;
            last_err   = err;
            erase_next = 0;
          end else begin
            bit disagree, confirm, lone, has_weak, single, localized, unconfirmed, all;
            bit hold_now, settled, suspect, trigger, on_home, near_clear;
            int split, new_rot, best_other;
            disagree = last_err != accepted;
            confirm = disagree && err == last_err;
            lone = disagree && !confirm;
            has_weak = (prev_key / 2) < chan.rel_thresh;
            single = prev_weak == 1 && prev_runner >= prev_key / 2 + loc_margin;
            localized = confirm && single && !before_weak && (key / 2) >= chan.rel_thresh &&
                !marked && !erase_next && !erase_was;
            near_clear = !head && (prev_tail == 0 ||
                (prev_tail == 1 && prev_key % 2 == 0 && prev_off >= 64 - 5));
            localized = localized && near_clear;
            unconfirmed = tentative && err != accepted;
            best_other = 0;
            for (int o = 0; o <= 2 * FRAME_SHIFT_MAX; o++)
            if (o != FRAME_SHIFT_MAX && run[o] > best_other) best_other = run[o];
            suspect = run[FRAME_SHIFT_MAX] < 3 && best_other > run[FRAME_SHIFT_MAX];
            on_home = err == accepted && run[FRAME_SHIFT_MAX] >= 6;
            trigger = (garbled || (probation > 0 && err != accepted)) && !hold && !doubt &&
                !prev_marked;
            hold_now = hold || doubt || trigger || prev_marked;
            settled = hold_now && !prev_marked && !marked && err == last_err &&
                (!(doubt || trigger) || run[FRAME_SHIFT_MAX] >= 3);
            split = (!confirm || hold_now) ? 64 : localized ? prev_off : 0;
            new_rot = (confirm && !hold_now) ? last_err : accepted;
            if (hold_now) localized = 1'b0;
            all = hold_now || (suspect && !confirm) || (confirm && !localized) || lone ||
                erase_next || (has_weak && !single) || unconfirmed;
            for (int j = 0; j < 64; j++) begin
              int idx;
              idx = prev_start + j - first_c;
              exp_rot[k][idx] = byte'((j < split) ? accepted : new_rot);
              exp_erase[k][idx] = all || (localized && j >= split - erase_half &&
                  j < split + erase_half);
            end
            if (((confirm && !localized && !hold_now) || unconfirmed) && have_before) begin
              for (int j = 0; j < 64; j++) exp_erase[k][before_start+j-first_c] = 1'b1;
            end
            // Doubt erases back to the trusted reference, as far as the symbols are still
            // held: a decision of the aligned beat holding reference m + 1 reaches the output
            // from aligned beat DELAY - 6 before it.
            if (trigger) begin
              int oldest;
              oldest = aligned_beat(start + 63) + 6 - DELAY;
              for (int c = trust_start; c < prev_start + 64; c++) begin
                if (c >= first_c && aligned_beat(c) >= oldest) exp_erase[k][c-first_c] = 1'b1;
              end
            end
            if (!hold_now && on_home && probation == 0) trust_start = prev_start - 4 * 64;
            if (!hold_now && probation > 0) probation--;
            if (settled && (doubt || trigger)) probation = 8;
            if (trigger) doubt = 1'b1;
            if (settled) doubt = 1'b0;
            if (hold_now ? (settled && disagree) : confirm) slip_at[k].push_back(start + 63);
            if (all) erase_at[k].push_back(start + 63);
            erase_was = erase_next;
            if (hold_now) begin
              if (settled) accepted = last_err;
              hold = !settled;
              erase_next = 1'b0;
              tentative = 1'b0;
            end else begin
              if (confirm) accepted = last_err;
              erase_next = lone || (confirm && !localized) || unconfirmed;
              tentative  = localized;
            end
            before_weak = has_weak;
            before_start = prev_start;
            have_before = 1'b1;
            last_err = err;
          end
          prev_marked = marked;
          prev_tail = tail;
          prev_key = key;
          prev_off = off;
          prev_weak = weak_count;
          prev_start = start;
          prev_runner = runner;
        end
      end
    endfunction

    // The later output is delayed by 2 * FRAME_SHIFT_MAX, so aligned beats start where
    // c + 2 * FRAME_SHIFT_MAX + max_skew is a multiple of LANES.
    function int aligned_beat(int c);
      int t;
      t = c + 2 * FRAME_SHIFT_MAX + chan.max_skew();
      return (t >= 0) ? t / LANES : -((-t + LANES - 1) / LANES);
    endfunction

    // A rising step mark erases the REACH beats ahead of its aligned beat and that beat on
    // both polarizations.
    function void reach();
      bit marked_before;
      int first;
      marked_before = 1'b0;
      first = first_c +
          ((LANES - (first_c + 2 * FRAME_SHIFT_MAX + chan.max_skew()) % LANES) % LANES);
      for (int c0 = first; c0 + LANES <= first_c + count; c0 += LANES) begin
        bit marked;
        marked = 1'b0;
        for (int c = c0; c < c0 + LANES; c++) if (chan.marked(c)) marked = 1'b1;
        if (marked && !marked_before) begin
          rise_at.push_back(c0);
          for (int c = c0 - REACH * LANES; c < c0 + LANES; c++) begin
            if (c >= first_c) for (int k = 0; k < 2; k++) exp_erase[k][c-first_c] = 1'b1;
          end
        end
        marked_before = marked;
      end
    endfunction

    // Decisions whose reference lies in [from, to), each counted once per tx polarization
    function int decisions(bit erasures, int k, int from, int to);
      int n;
      n = 0;
      if (erasures) begin
        foreach (erase_at[k][j]) n += int'(erase_at[k][j] >= from && erase_at[k][j] < to);
        foreach (rise_at[j]) n += int'(rise_at[j] >= from && rise_at[j] < to);
      end else foreach (slip_at[k][j]) n += int'(slip_at[k][j] >= from && slip_at[k][j] < to);
      return n;
    endfunction

    function int ref_symbol(int c);
      int s;
      s = chan.sf_pos(c);
      return (s < HDR_LEN) ? s : HDR_LEN + (s - HDR_LEN) / 64;
    endfunction

    function bit covers(int c);
      return c >= first_c && c < first_c + count - 128;
    endfunction
  endclass

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  frame_cfg_t cfg;
  logic restart;
  logic in_valid = 1'b0;
  beat_side_t side;
  soft_sym_t [LANES-1:0] in_x;
  soft_sym_t [LANES-1:0] in_y;
  logic out_valid;
  sf_index_t out_index;
  frame_sym_t [LANES-1:0] out_x;
  frame_sym_t [LANES-1:0] out_y;
  frame_status_t status;

  pdsp_frame #(
      .LANES(LANES)
  ) dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cfg    (cfg),
      .i_restart(restart),
      .i_valid  (in_valid),
      .i_side   (side),
      .i_x      (in_x),
      .i_y      (in_y),
      .o_valid  (out_valid),
      .o_index  (out_index),
      .o_x      (out_x),
      .o_y      (out_y),
      .o_status (status)
  );

  always #1 clk = ~clk;

  // TEST STATE
  channel chan;
  slip_reference reference;
  bit exact;
  int bubble_percent;
  int max_cycles;
  int errors;
  int cycle;
  longint global_pos;  // next input symbol position
  longint base_pos;  // global position of beat 0 after the latest reset
  bit base_taken;
  bit reset_request;
  bit verbose;
  int good;  // superframes delivered with under 10% of payload erased
  int started;  // superframes with their first 8,192 symbols delivered mostly unerased
  int beats_out;
  int delivered;  // superframes delivered whole
  int cur_sf;
  int cur_c0;
  int cur_kept;
  int cur_erased_payload;
  int cur_payload;
  bit cur_valid;
  bit cur_cut;  // cut by a reset, not counted
  int sf_erased_payload[int];
  int sf_payload[int];
  bit lane_seen[LANES];
  int cur_lane;
  int lost_pulses;
  int found_pulses;
  int same_pulses;
  int slip_pulses;
  int erased_after_event;
  int unerased_after_event;
  bit event_armed;
  bit watch_loss;
  bit deliver_gap;  // keep fell to 0 after the event
  bit count_check;  // compare the status counts with the reference
  longint last_out_c;  // tx count of the latest kept output lane
  int count_seen[2][2];  // status counts in the window, slip then erased, per tx polarization
  int double_seen;  // clocks with a count of two
  bit window_done;
  bit sf2_erase[2][SF];  // erase flag of every symbol of superframe 2 at the output
  longint cdc_at;  // global position of the first symbol after a response move
  int cdc_size;  // the move, 0 for none
  longint cdc_more_at[$];  // later response moves
  int cdc_more_size[$];
  int leak_lo;  // wrong unflagged symbols in [leak_lo, leak_hi) are listed, not failed
  int leak_hi;
  int leak_c[2][$];
  int relock_c;  // erased payload in [relock_c, relock_end) is counted
  int relock_end;
  int late_erased;
  bit realign_test;  // a move whose moved symbols must leave realigned
  int realign_f[2];  // first s of the range, as a tx count, per tx polarization
  int realign_c[2];  // first tx count that must leave unerased
  int realign_erased[2];  // erased payload from realign_c to relock_end
  int last_erased_c;

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic void correct(int llr0_in, int llr1_in, int e, output int llr0,
                                  output int llr1);
    llr0 = llr0_in;
    llr1 = llr1_in;
    for (int n = 0; n < (4 - e) % 4; n++) begin
      int held;
      held = llr0;
      llr0 = -llr1;
      llr1 = held;
    end
  endfunction

  // DRIVER
  always @(negedge clk) begin
    cycle <= cycle + 1;
    rst_n <= !reset_request;
    if (reset_request) base_taken <= 1'b0;
    if ($urandom_range(99) < bubble_percent) begin
      in_valid <= 1'b0;
      in_x <= 'x;
      in_y <= 'x;
    end else begin
      soft_sym_t [LANES-1:0] x, y;
      for (int i = 0; i < LANES; i++) begin
        x[i] = chan.rx(0, int'(global_pos) + i);
        y[i] = chan.rx(1, int'(global_pos) + i);
      end
      in_valid <= 1'b1;
      in_x <= x;
      in_y <= y;
      side.tag <= '0;
      side.freq <= '0;
      side.step <= chan.flagged(int'(global_pos), int'(global_pos) + LANES);
      side.move <= '0;
      if (cdc_size != 0 && cdc_at >= global_pos && cdc_at < global_pos + LANES) begin
        side.move.valid <= 1'b1;
        side.move.symbols <= 4'(cdc_size);
        side.move.lane <= 8'(cdc_at - global_pos);
      end
      foreach (cdc_more_at[j]) begin
        if (cdc_more_at[j] >= global_pos && cdc_more_at[j] < global_pos + LANES) begin
          side.move.valid <= 1'b1;
          side.move.symbols <= 4'(cdc_more_size[j]);
          side.move.lane <= 8'(cdc_more_at[j] - global_pos);
        end
      end
      if (!reset_request && !base_taken) begin
        base_pos   <= global_pos;
        base_taken <= 1'b1;
      end
      global_pos <= global_pos + LANES;
    end
  end

  // SCOREBOARD
  always @(negedge clk) begin
    if (verbose && (status.lock_found || status.lock_lost || status.pol_same))
      $display(
          "cycle %0d: found %0d lost %0d same %0d, input at %0d",
          cycle,
          status.lock_found,
          status.lock_lost,
          status.pol_same,
          global_pos
      );
    if (verbose && rst_n && (|dut.hit))
      $display(
          "cycle %0d: hits %b at %0d %0d pol %b, state %0d, raw %0d",
          cycle,
          dut.hit,
          dut.hit_pos[0],
          dut.hit_pos[1],
          dut.hit_pol,
          dut.u_lock.state_r,
          dut.raw_pos
      );
    if (verbose && (dut.realign != 2'b00))
      $display(
          "cycle %0d: realign %b from %0d %0d, switch %0d %0d, output at %0d",
          cycle,
          dut.realign,
          dut.realign_from[0],
          dut.realign_from[1],
          dut.switch_index[0],
          dut.switch_index[1],
          dut.u_out.out_index
      );
    if (status.lock_lost) lost_pulses++;
    if (status.lock_found) found_pulses++;
    if (status.pol_same) same_pulses++;
    if (|status.slip) slip_pulses++;
    if (!rst_n) begin
      beats_out = 0;
      if (cur_valid) cur_cut = 1'b1;
    end else if (out_valid) begin
      for (int i = 0; i < LANES; i++) begin
        for (int k = 0; k < 2; k++) begin
          frame_sym_t sym;
          int s;
          sym = (k == 0) ? out_x[i] : out_y[i];
          s   = (int'(out_index) + i) % SF;
          if (k == 0) begin
            if (sym.keep && s == 0) begin
              longint t_est;
              int c_est, n;
              if (cur_valid && !cur_cut) fail($sformatf("superframe %0d ended early", cur_sf));
              t_est = base_pos + longint'(beats_out - DELAY) * LANES + i;
              c_est = chan.tx_count(chan.max_skew() == chan.skew[0] ? 0 : 1, int'(t_est));
              n = chan.sf_num(c_est + SF / 2);
              cur_sf = n;
              cur_c0 = chan.sf_start(n);
              cur_kept = 0;
              cur_payload = 0;
              cur_erased_payload = 0;
              cur_valid = 1'b1;
              cur_cut = 1'b0;
              cur_lane = i;
              if (verbose) $display("cycle %0d: superframe %0d starts at lane %0d", cycle, n, i);
            end
            if (sym.keep && !cur_valid) fail("keep outside a superframe");
            if (!sym.keep && cur_valid && !cur_cut) fail($sformatf("keep fell at s = %0d", s));
            if (!sym.keep && cur_valid) cur_valid = 1'b0;
            if (event_armed && !sym.keep) deliver_gap = 1'b1;
          end
          if (out_x[i].keep != out_y[i].keep) fail("keep differs");
          if (sym.keep && cur_valid) begin
            int c, llr0, llr1;
            c = cur_c0 + s;
            chan.tx_llr(k, c, llr0, llr1);
            if (k == 0) cur_kept++;
            if (k == 0 && i == 0) last_out_c = c;
            if (cur_sf == 2) sf2_erase[k][s] = sym.erase;
            if (chan.is_payload(s)) begin
              if (k == 0) cur_payload++;
              if (sym.erase) cur_erased_payload++;
              if (sym.erase && c >= relock_c && c < relock_end) late_erased++;
              if (sym.erase && realign_test && c >= realign_c[k] && c < relock_end)
                realign_erased[k]++;
              if (sym.erase && c >= leak_lo && c < relock_end && c > last_erased_c)
                last_erased_c = c;
              if (!sym.erase && (int'(sym.llr0) != llr0 || int'(sym.llr1) != llr1) &&
                  c >= leak_lo && c < leak_hi)
                leak_c[k].push_back(c);
              else if (!sym.erase && (int'(sym.llr0) != llr0 || int'(sym.llr1) != llr1))
                fail($sformatf(
                     "tx %0d sf %0d s %0d left wrong and unflagged: %0d %0d, sent %0d %0d",
                     k,
                     cur_sf,
                     s,
                     int'(sym.llr0),
                     int'(sym.llr1),
                     llr0,
                     llr1
                     ));
            end
            if (sym.erase && (sym.llr0 != 0 || sym.llr1 != 0)) fail("erased symbol with LLRs");
            if (event_armed && !deliver_gap) begin
              if (sym.erase) erased_after_event++;
              else unerased_after_event++;
            end
            if (exact && reference.covers(c)) begin
              int exp0, exp1;
              bit exp_erase;
              soft_sym_t rx;
              rx = chan.rx(k ^ int'(chan.swap), c + chan.skew[k^int'(chan.swap)]);
              exp_erase = reference.exp_erase[k][c-reference.first_c] ||
                  reference.header_missed[cur_sf];
              correct(int'(rx.llr0), int'(rx.llr1), int'(reference.exp_rot[k][c-reference.first_c]),
                      exp0, exp1);
              if (exp_erase) begin
                exp0 = 0;
                exp1 = 0;
              end
              if (sym.erase != exp_erase || int'(sym.llr0) != exp0 || int'(sym.llr1) != exp1)
                fail($sformatf(
                     "tx %0d sf %0d s %0d: erase %0d llr %0d %0d, reference %0d %0d %0d",
                     k,
                     cur_sf,
                     s,
                     int'(sym.erase),
                     int'(sym.llr0),
                     int'(sym.llr1),
                     exp_erase,
                     exp0,
                     exp1
                     ));
            end
          end
          if (k == 1 && sym.keep && cur_valid && cur_kept == 8192 &&
              cur_erased_payload * 10 < 2 * cur_payload) begin
            started++;
            lane_seen[cur_lane] = 1'b1;
          end
          if (k == 1 && sym.keep && cur_valid && s == SF - 1) begin
            if (cur_kept != SF) fail($sformatf("superframe %0d kept %0d", cur_sf, cur_kept));
            if (cur_payload != PAYLOAD_PER_SF) fail("payload count");
            sf_erased_payload[cur_sf] = cur_erased_payload;
            sf_payload[cur_sf] = cur_payload;
            delivered++;
            cur_valid = 1'b0;
            if (cur_erased_payload * 10 < 2 * cur_payload) begin
              good++;
            end
            $display("superframe %0d delivered, %0d of %0d payload symbols erased (both pols)",
                     cur_sf, cur_erased_payload, 2 * cur_payload);
          end
        end
      end
      beats_out++;
    end
    // A decision taken in this clock belongs to a reference about DELAY - 3 beats ahead of
    // the output.
    if (count_check && rst_n && reference != null && last_out_c >= 0) begin
      longint c_decided;
      c_decided = last_out_c + longint'(DELAY - 3) * LANES;
      if (c_decided >= reference.count_from && c_decided < reference.count_to) begin
        for (int k = 0; k < 2; k++) begin
          count_seen[k][0] += int'(status.slip[k]);
          count_seen[k][1] += int'(status.erased[k]);
          if (status.slip[k] == 2'd2 || status.erased[k] == 2'd2) double_seen++;
        end
      end
      if (c_decided >= reference.count_to) window_done = 1'b1;
    end
    // The output seen here was formed before the loss or restart took effect.
    if (watch_loss && (status.lock_lost || restart)) event_armed = 1'b1;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > max_cycles) $fatal(1, "watchdog at cycle %0d, %0d superframes", cycle, delivered);
  end

  function automatic bit erased_at(int k, int c);
    if (!sf_payload.exists(2)) begin
      errors++;
      $error("superframe 2 not delivered");
      return 1'b0;
    end
    return sf2_erase[k][c-chan.sf_start(2)];
  endfunction

  // SCENARIOS
  task automatic wait_good(int count);
    while (good < count) @(negedge clk);
  endtask

  task automatic wait_delivered(int count);
    while (delivered < count) @(negedge clk);
  endtask

  task automatic wait_input(int c);
    while (global_pos < longint'(c)) @(negedge clk);
  endtask

  task automatic reset_dut(int clocks);
    reset_request = 1'b1;
    repeat (clocks) @(negedge clk);
    reset_request = 1'b0;
    @(negedge clk);
  endtask

  function automatic int beat_aligned(channel next, int c, int p);
    int t;
    t = c + next.skew[p];
    return t - (t % LANES) - next.skew[p];
  endfunction

  function automatic bit has_prefix(string name, string prefix);
    return name.len() > prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
  endfunction

  // Moves of the stream: late_N and early_N by -N and +N symbols, lo_late_N and lo_early_N
  // the same with a flagged beat, lo_step as lo_early_2. With clean_ no wrong unflagged
  // symbol is allowed anywhere, and chance_ adds a move placed so that the two references
  // after it match by chance.
  function automatic int move_of(string name);
    string rest;
    int sign;
    if (name == "lo_step") return 2;
    rest = name;
    if (has_prefix(rest, "clean_")) rest = rest.substr(6, rest.len() - 1);
    if (has_prefix(rest, "chance_")) rest = rest.substr(7, rest.len() - 1);
    if (rest.len() > 3 && rest.substr(0, 2) == "lo_") rest = rest.substr(3, rest.len() - 1);
    sign = 0;
    if (rest.len() > 5 && rest.substr(0, 4) == "late_") begin
      sign = -1;
      rest = rest.substr(5, rest.len() - 1);
    end else if (rest.len() > 6 && rest.substr(0, 5) == "early_") begin
      sign = 1;
      rest = rest.substr(6, rest.len() - 1);
    end
    return sign * rest.atoi();
  endfunction

  function automatic bit move_strict(string name);
    return has_prefix(name, "clean_") || has_prefix(name, "chance_");
  endfunction

  // Response moves of cdc: cdc_pN_lL and cdc_mN_lL move by +N and -N at lane L, and lane
  // "last" is LANES - 1.
  function automatic int cdc_move_of(string name);
    if (!has_prefix(name, "cdc_") || name.len() < 8) return 0;
    return (name.substr(4, 4) == "m" ? -1 : 1) * name.substr(5, 5).atoi();
  endfunction

  function automatic int cdc_lane_of(string name);
    string lane;
    lane = name.substr(8, name.len() - 1);
    return (lane == "last") ? LANES - 1 : lane.atoi();
  endfunction

  // First move position from c on, at the same place in its interval, whose two following
  // references match their known symbols by chance on both polarizations, or on tx X alone
  // when no such position comes before the end of the search.
  function automatic int chance_shift(channel next, int from, int move);
    int fallback;
    fallback = -1;
    for (int c = from; c < from + 64 * 600; c += 64) begin
      bit [1:0] match;
      next.jump_t = {c};
      next.jump_j = {move};
      match = 2'b11;
      for (int k = 0; k < 2; k++) begin
        int found;
        found = 0;
        for (int t = c; found < 2; t++) begin
          if (next.sf_pos(t) >= HDR_LEN && next.sf_pos(t) % 64 == 63) begin
            soft_sym_t sym;
            sym = next.rx(k, t);
            if (sym.dec != next.known[k][HDR_LEN+(next.sf_pos(t)-HDR_LEN)/64]) match[k] = 1'b0;
            found++;
          end
        end
      end
      if (match == 2'b11) return c;
      if (match[0] && fallback < 0) fallback = c;
    end
    if (fallback < 0) $fatal(1, "no move position with two references matching by chance");
    return fallback;
  endfunction

  // Error of the symbol at offset d from a reference against its known symbol.
  function automatic int reference_error(channel next, int k, int c, int d);
    int p, s, j;
    soft_sym_t sym;
    bit [1:0] known;
    p = k ^ int'(next.swap);
    s = next.sf_pos(c);
    j = (s < HDR_LEN) ? s : HDR_LEN + (s - HDR_LEN) / 64;
    sym = next.rx(p, c + next.skew[p] + d);
    known = next.known[k][j];
    return (int'({sym.dec[1], sym.dec[1] ^ sym.dec[0]}) - int'({known[1], known[1] ^ known[0]}) +
            4) % 4;
  endfunction

  // Start of the realigned range of a move of the stream by d on tx k, worked out from the
  // references of the stimulus by the rules of the realignment: the request where the run
  // at d reaches 10 while the home run is below 10, then the first of the seven references
  // before it whose home error differs from the error at d. Returns the tx count of
  // s = 64 (B + 1), or -1.
  function automatic int realign_start(channel next, int k, int d, int c_move);
    int first, run_home, run_move, last_home, last_move, refs;
    int c_ref[$];
    int home [$];
    first = c_move - 64 * 20;
    first = first - next.sf_pos(first) % 64 + 63;
    run_home = 0;
    run_move = 0;
    last_home = -1;
    last_move = -1;
    for (int c = first; c < c_move + 64 * 40; c += 64) begin
      int e_home, e_move;
      e_home = reference_error(next, k, c, 0);
      e_move = reference_error(next, k, c, d);
      run_home = (e_home == last_home) ? (run_home < 15 ? run_home + 1 : 15) : 0;
      run_move = (e_move == last_move) ? (run_move < 15 ? run_move + 1 : 15) : 0;
      last_home = e_home;
      last_move = e_move;
      c_ref.push_back(c);
      home.push_back(e_home);
      if (c > c_move && run_move >= FRAME_MOVE_RUN && run_home < FRAME_MOVE_RUN) begin
        refs = c_ref.size();
        for (int j = refs - 8; j < refs - 1; j++) begin
          if (home[j] != e_move) begin
            $display("tx %0d: request %0d symbols after the move, bound %0d after it", k,
                     c - c_move, c_ref[j] - c_move);
            return c_ref[j] + 1;
          end
        end
        return -1;
      end
    end
    return -1;
  endfunction

  function automatic bit move_flagged(string name);
    return name == "lo_step" || (name.len() > 3 && name.substr(0, 2) == "lo_");
  endfunction

  function automatic bit move_followed(string name);
    return move_of(name) >= -FRAME_SHIFT_MAX && move_of(name) <= FRAME_SHIFT_MAX;
  endfunction

  task automatic run_scenario(string name, int start_lane);
    channel next;
    int want;
    int limit;
    int first_cycle;
    int realign_lane;

    // realign_late_N_lL and realign_early_N_lL move the stream at lane L of its input beat
    // (last for LANES - 1) and fail on anything erased after the realigned range begins.
    realign_test = has_prefix(name, "realign_");
    realign_lane = 0;
    if (realign_test) begin
      int cut;
      string lane;
      cut = name.len() - 1;
      while (cut > 0 && name.substr(cut, cut + 1) != "_l") cut--;
      lane = name.substr(cut + 2, name.len() - 1);
      realign_lane = (lane == "last") ? LANES - 1 : lane.atoi();
      name = {"clean_", name.substr(8, cut - 1)};
    end

    // fresh DUT, channel and scoreboard
    reset_request = 1'b1;
    repeat (3) @(negedge clk);
    next = new();
    next.start0 = int'(global_pos) + 16 * LANES + start_lane;
    next.weak_from = next.sf_start(1);
    exact = 1'b1;
    bubble_percent = 1;
    want = 2;
    limit = 4;
    cfg.hdr_thresh = 8'd96;
    cfg.miss_limit = 4'd2;
    cfg.rel_thresh = rel_t'(next.rel_thresh);
    cfg.erase_half = 4'd4;
    if (!$value$plusargs("loc_margin=%d", cfg.loc_margin)) cfg.loc_margin = FRAME_LOC_MARGIN;
    count_check = 1'b0;
    leak_lo = 0;
    leak_hi = 0;
    relock_c = 0;
    relock_end = 0;
    late_erased = 0;
    realign_erased = '{0, 0};
    realign_c = '{0, 0};
    realign_f = '{0, 0};
    last_erased_c = 0;
    leak_c[0].delete();
    leak_c[1].delete();
    cdc_size = 0;
    cdc_more_at.delete();
    cdc_more_size.delete();

    case (name)
      "slips": begin
        int c2, c3;
        c2 = next.sf_start(2);
        c3 = next.sf_start(3);
        next.swap = 1'b1;
        bubble_percent = 10;
        want = 4;
        limit = 6;
        // mid-interval, on a reference, on a beat boundary, slip and back in one interval,
        // and the late slip whose next reference is header symbol 63
        next.slip_k = {0, 0, 0, 0, 0, 1, 1, 1, 0, 1};
        next.slip_c = {
          c2 + 1000,
          c2 + 64 * 40 + 63,
          beat_aligned(next, c2 + 20000, 1),
          c2 + 32005,
          c2 + 32040,
          c2 + 5000,
          c2 + 40000,
          c3 + 64 * 100 + 63,
          c3 + 65480,
          c3 + 65480
        };
        next.slip_d = {1, 1, 3, 1, 3, 2, 3, 1, 1, 3};
        // two reference errors, unlike and alike
        next.perr_k = {0, 0, 1, 1};
        next.perr_c = {
          c2 + 64 * 300 + 63, c2 + 64 * 301 + 63, c2 + 64 * 600 + 63, c2 + 64 * 601 + 63
        };
        next.perr_d = {1, 2, 1, 1};
        count_check = 1'b1;
      end
      "patterns": begin
        int c2;
        c2 = next.sf_start(2);
        next.weak_from = next.sf_start(4);
        bubble_percent = 5;
        want = 3;
        limit = 6;
        count_check = 1'b1;
        // a slip at a symbol that is not weak while another one is
        next.weak_k = {0};
        next.weak_c = {c2 + 64 * 100 + 10};
        next.weak_rel = {10};
        next.slip_k = {0};
        next.slip_c = {c2 + 64 * 100 + 40};
        next.slip_d = {1};
        next.slip_rel = {next.rel_thresh + 1};
        // two alike reference errors after an interval with one weak symbol
        next.weak_k.push_back(0);
        next.weak_c.push_back(c2 + 64 * 200 + 20);
        next.weak_rel.push_back(5);
        next.perr_k = {0, 0};
        next.perr_c = {c2 + 64 * 200 + 63, c2 + 64 * 201 + 63};
        next.perr_d = {1, 1};
        // a slip and a slip back in one interval, only the first weak
        next.slip_k.push_back(1);
        next.slip_c.push_back(c2 + 64 * 300 + 10);
        next.slip_d.push_back(1);
        next.slip_rel.push_back(10);
        next.slip_k.push_back(1);
        next.slip_c.push_back(c2 + 64 * 300 + 30);
        next.slip_d.push_back(3);
        next.slip_rel.push_back(next.rel_thresh + 1);
        // a weak slip that is still localized
        next.slip_k.push_back(1);
        next.slip_c.push_back(c2 + 64 * 400 + 25);
        next.slip_d.push_back(2);
        next.slip_rel.push_back(2);
      end
      "margin": begin
        int c2;
        c2 = next.sf_start(2);
        next.weak_from = next.sf_start(4);
        bubble_percent = 5;
        want = 3;
        limit = 6;
        count_check = 1'b1;
        // A weak slip whose runner-up is exactly the margin above it, and one a step short
        cfg.loc_margin = rel_t'(45);
        next.slip_k = {0, 0};
        next.slip_c = {c2 + 64 * 100 + 25, c2 + 64 * 200 + 25};
        next.slip_d = {1, 1};
        next.slip_rel = {5, 6};
        next.weak_k = {0, 0};
        next.weak_c = {c2 + 64 * 100 + 50, c2 + 64 * 200 + 50};
        next.weak_rel = {50, 50};
      end
      "foe_restart": begin
        int c_restart;
        want = 3;
        next.weak_from = next.sf_start(4);
        c_restart = next.sf_start(2) + 20000;
        // slips at reliable jumps while the estimate restarts, all under the flag
        next.slip_k = {0, 1, 0, 1};
        next.slip_c = {c_restart + 100, c_restart + 700, c_restart + 1500, c_restart + 2300};
        next.slip_d = {1, 3, 2, 2};
        next.slip_rel = {120, 120, 120, 120};
        next.flag_lo = {c_restart};
        next.flag_hi = {c_restart + 2500};
      end
      "random", "random_dense": begin
        int c;
        int slip_gap, error_gap;
        slip_gap = (name == "random") ? 3000 : 600;
        error_gap = (name == "random") ? 200 : 20;
        bubble_percent = 5;
        want = 3;
        // a slip inside a header erases that superframe, which may cost one more
        limit = 6;
        next.skew[int'($urandom_range(1))] = int'($urandom_range(8));
        next.swap = 1'($urandom_range(1));
        // slips at least 200 symbols apart, isolated reference errors
        for (int k = 0; k < 2; k++) begin
          c = next.sf_start(2) + int'($urandom_range(500));
          while (c < next.sf_start(
              4
          ) - 1000) begin
            next.slip_k.push_back(k);
            next.slip_c.push_back(c);
            next.slip_d.push_back(int'($urandom_range(1, 3)));
            c += 200 + int'($urandom_range(slip_gap));
          end
          c = next.sf_start(2) + 64 * int'($urandom_range(40)) + 63;
          while (c < next.sf_start(
              4
          ) - 1000) begin
            next.perr_k.push_back(k);
            next.perr_c.push_back(c);
            next.perr_d.push_back(int'($urandom_range(1, 3)));
            c += 64 * (3 + int'($urandom_range(error_gap)));
          end
        end
        if (verbose) begin
          foreach (next.slip_c[j])
          $display(
              "slip tx %0d sf %0d s %0d by %0d",
              next.slip_k[j],
              next.sf_num(
                  next.slip_c[j]
              ),
              next.sf_pos(
                  next.slip_c[j]
              ),
              next.slip_d[j]
          );
          foreach (next.perr_c[j])
          $display(
              "reference error tx %0d sf %0d s %0d by %0d",
              next.perr_k[j],
              next.sf_num(
                  next.perr_c[j]
              ),
              next.sf_pos(
                  next.perr_c[j]
              ),
              next.perr_d[j]
          );
        end
        $display("%0d slips and %0d reference errors, skew %0d %0d, swap %0d", next.slip_c.size(),
                 next.perr_c.size(), next.skew[0], next.skew[1], next.swap);
      end
      "skew_plus": begin
        next.skew[1] = 8;
        want = 3;
        next.slip_k = {0, 1};
        next.slip_c = {
          beat_aligned(next, next.sf_start(2) + 777, 0),
          beat_aligned(next, next.sf_start(2) + 777, 1)
        };
        next.slip_d = {1, 1};
      end
      "skew_minus": begin
        next.skew[0] = 8;
        bubble_percent = 25;
        want = 3;
        next.slip_k = {0, 1};
        next.slip_c = {next.sf_start(2) + 64 * 9 + 63, next.sf_start(2) + 64 * 9 + 64};
        next.slip_d = {3, 3};
      end
      "lock_loss": begin
        exact = 1'b0;
        cfg.miss_limit = 4'd1;
        next.corrupt_sf = {3};
        want = 3;
        limit = 7;
      end
      "restart", "reset": begin
        exact = 1'b0;
        bubble_percent = 10;
        want = 3;
        limit = 7;
      end
      "alias": begin
        next.weak_from = next.sf_start(4);
        next.alias_c0 = next.sf_start(2) + 20000;
        next.alias_c1 = next.alias_c0 + 3001;
        next.flag_lo = {next.alias_c0};
        next.flag_hi = {next.alias_c1 + 1};
        want = 3;
      end
      "alias_late": begin
        int lag;
        // flagged exactly REACH beats after the beat that holds the first turned symbol
        if (!$value$plusargs("alias_lag=%d", lag)) lag = REACH;
        next.weak_from = next.sf_start(4);
        // Every reference then carries rotation 0, so no decision erases the turned data
        // before the flag and only the reach covers it.
        next.alias_c0 = next.sf_start(2) + 20003;
        next.alias_c1 = next.alias_c0 + ALIAS_SYMBOLS;
        next.flag_lo = {next.alias_c0 - next.alias_c0 % LANES + lag * LANES};
        next.flag_hi = {next.alias_c1 + 1};
        want = 3;
      end
      "alias_flicker": begin
        int first_flag;
        // a late flag that drops for a beat or two at a time, so rising marks follow
        // each other while the range of the one before is still leaving
        next.weak_from = next.sf_start(4);
        next.alias_c0 = next.sf_start(2) + 20003;
        next.alias_c1 = next.alias_c0 + ALIAS_SYMBOLS;
        first_flag = next.alias_c0 - next.alias_c0 % LANES + REACH * LANES;
        next.flag_lo = {};
        next.flag_hi = {};
        for (int n = 0; n < 12; n++) begin
          next.flag_lo.push_back(first_flag + 5 * n * LANES);
          next.flag_hi.push_back(first_flag + (5 * n + 3 + n % 2) * LANES);
        end
        next.flag_lo.push_back(first_flag + 60 * LANES);
        next.flag_hi.push_back(next.alias_c1 + 1);
        want = 3;
        count_check = 1'b1;
      end
      "header_miss": begin
        next.corrupt_sf = {3};
        // reference errors at s = 127 so that the references around the header disagree
        next.perr_k = {0, 1};
        next.perr_c = {next.sf_start(3) + 127, next.sf_start(3) + 127};
        next.perr_d = {1, 1};
        want = 4;
        limit = 7;
      end
      "header_slip": begin
        next.weak_from = next.sf_start(8);
        next.slip_k = {0};
        next.slip_c = {next.sf_start(3) + 40};
        next.slip_d = {2};
        want = 4;
        limit = 7;
      end
      "start_lanes": begin
        exact = 1'b0;
        limit = 2 * LANES + 4;
      end
      "pol_same": begin
        exact = 1'b0;
        next.same = 1'b1;
        next.skew[1] = 3;
        limit = 3;
      end
      "pilot_slip": begin
        int c2;
        c2 = next.sf_start(2);
        next.weak_from = next.sf_start(4);
        want = 3;
        limit = 6;
        // strong slips on a reference and three symbols ahead of one, each with one weak
        // symbol well ahead of it in its interval
        next.weak_k = {0, 1};
        next.weak_c = {c2 + 64 * 100 + 37, c2 + 64 * 200 + 30};
        next.weak_rel = {10, 10};
        next.slip_k = {0, 1};
        next.slip_c = {c2 + 64 * 100 + 63, c2 + 64 * 200 + 60};
        next.slip_d = {1, 3};
        next.slip_rel = {200, 200};
      end
      "cdc_range": begin
        int t0;
        exact = 1'b0;
        next.weak_from = next.sf_start(8);
        // three moves of +4 symbols, the third beyond the delay room
        t0 = next.sf_start(2) + 20000;
        t0 = t0 - t0 % LANES + 3;
        cdc_size = 4;
        cdc_at = t0;
        cdc_more_at = {t0 + 2000, t0 + 4000};
        cdc_more_size = {4, 4};
        next.jump_t = {t0, t0 + 2000, t0 + 4000};
        next.jump_j = {-4, -4, -4};
        next.garble_lo = t0 - 4;
        next.garble_hi = t0 + 5;
        next.garble_more = {t0 + 2000 - 4, t0 + 4000 - 4};
        want = 3;
        limit = 7;
      end
      default: begin
        int c_shift;
        if (cdc_move_of(name) != 0) begin
          int t0;
          exact = 1'b0;
          next.weak_from = next.sf_start(8);
          t0 = next.sf_start(2) + 20000;
          t0 = t0 - t0 % LANES + cdc_lane_of(name);
          cdc_size = cdc_move_of(name);
          cdc_at = t0;
          next.jump_t = {t0};
          next.jump_j = {-cdc_size};
          next.garble_lo = t0 - 4;
          next.garble_hi = t0 + 5;
          want = 3;
          limit = 5;
          relock_c = t0 + 3 * 64;
          relock_end = next.sf_start(4);
        end else begin
          if (move_of(name) == 0) $fatal(1, "unknown scenario %s", name);
          exact = 1'b0;
          next.weak_from = next.sf_start(8);
          c_shift = next.sf_start(2) + 20000;
          if (has_prefix(name, "chance_")) begin
            c_shift = chance_shift(next, next.sf_start(2) + 5000, move_of(name));
            $display("move placed %0d symbols into superframe 2", c_shift - next.sf_start(2));
          end
          if (realign_test) c_shift = c_shift - c_shift % LANES + realign_lane;
          next.jump_t = {c_shift};
          next.jump_j = {move_of(name)};
          if (realign_test) begin
            int size;
            size = (move_of(name) < 0) ? -move_of(name) : move_of(name);
            for (int k = 0; k < 2; k++) begin
              realign_f[k] = realign_start(next, k, -move_of(name), c_shift);
              if (realign_f[k] < 0) $fatal(1, "stimulus gives no bound for the realignment");
              realign_c[k] = realign_f[k] + 5 + size;
            end
          end
          // the local-oscillator step flags a beat as well
          if (move_flagged(name)) next.flag_t = {c_shift};
          want = 3;
          limit = 5;
          leak_lo = c_shift - 64;
          leak_hi = c_shift + RELOCK;
          relock_c = c_shift + RELOCK;
          relock_end = next.sf_start(4);
          // Not followed: the moved rest of superframe 2 is listed, superframe 3 is erased
          // whole, lock ends at header 4 and returns with the second header after it.
          if (!move_followed(name)) begin
            leak_hi = next.sf_start(3);
            relock_c = 0;
            relock_end = 0;
            want = 4;
            limit = 9;
          end
          if (move_strict(name)) leak_hi = 0;
        end
      end
    endcase

    if (limit < want + 2) limit = want + 2;
    chan = next;
    if (exact) begin
      reference = new(
          chan,
          chan.sf_start(
              0
          ),
          5 * SF,
          int'(cfg.erase_half),
          int'(cfg.loc_margin),
          chan.sf_start(
              1
          ) + SF / 2,
          chan.sf_start(
              3
          ) + SF / 2
      );
      reference.run(int'(cfg.hdr_thresh));
      reference.reach();
    end
    delivered = 0;
    good = 0;
    started = 0;
    lost_pulses = 0;
    found_pulses = 0;
    same_pulses = 0;
    slip_pulses = 0;
    event_armed = 1'b0;
    watch_loss = 1'b0;
    deliver_gap = 1'b0;
    erased_after_event = 0;
    unerased_after_event = 0;
    last_out_c = -1;
    count_seen = '{default: 0};
    double_seen = 0;
    window_done = 1'b0;
    sf_payload.delete();
    sf_erased_payload.delete();
    foreach (lane_seen[i]) lane_seen[i] = 1'b0;
    first_cycle = cycle;
    max_cycles = cycle + limit * SF / LANES * 100 / (100 - bubble_percent);
    reset_request = 1'b0;
    $display("scenario %s, superframes start at lane %0d", name, chan.start0 % LANES);

    case (name)
      "lock_loss": begin
        wait_delivered(1);
        watch_loss = 1'b1;
        wait (deliver_gap);
        watch_loss  = 1'b0;
        event_armed = 1'b0;
        if (unerased_after_event != 0) fail("symbols left unerased after the loss");
        if (erased_after_event == 0) fail("no erased remainder after the loss");
        $display("after loss: %0d erased, %0d unerased", erased_after_event, unerased_after_event);
        wait_delivered(want);
        if (sf_payload.exists(3)) fail("superframe with a missed header was delivered");
        if (!sf_payload.exists(5)) fail("no relock on superframe 5");
      end
      "restart": begin
        wait_delivered(1);
        wait_input(chan.sf_start(2) + 30000);
        watch_loss = 1'b1;
        @(negedge clk);
        restart <= 1'b1;
        @(negedge clk);
        restart <= 1'b0;
        wait (deliver_gap);
        watch_loss  = 1'b0;
        event_armed = 1'b0;
        if (unerased_after_event != 0) fail("symbols left unerased after the restart");
        if (erased_after_event == 0) fail("no erased remainder after the restart");
        $display("after restart: %0d erased, %0d unerased", erased_after_event,
                 unerased_after_event);
        wait_delivered(want);
        if (!sf_payload.exists(2) || !sf_payload.exists(4)) fail("superframes 2 and 4 expected");
      end
      "reset": begin
        wait_delivered(1);
        wait_input(chan.sf_start(2) + 30000);
        @(negedge clk);
        reset_dut(5);
        if (status != '0) fail("status not cleared by reset");
        wait_delivered(want);
        if (!sf_payload.exists(4)) fail("no relock after reset");
      end
      "alias", "alias_late", "alias_flicker": begin
        int first, unerased, erased_after;
        wait_delivered(want);
        first = chan.alias_c0 - chan.alias_c0 % LANES;
        first = first - chan.sf_pos(first) % 64;
        if (name != "alias") first = chan.alias_c0;
        unerased = 0;
        erased_after = 0;
        for (int c = first; c <= chan.alias_c1; c++)
        if (chan.is_payload(chan.sf_pos(c)) && !(erased_at(0, c) && erased_at(1, c))) unerased++;
        for (int c = chan.alias_c1 + 4 * 64; c < chan.sf_start(3); c++)
        if (chan.is_payload(chan.sf_pos(c)) && (erased_at(0, c) || erased_at(1, c))) erased_after++;
        $display("%s: %0d turned symbols left unerased, %0d erased from 256 after it", name,
                 unerased, erased_after);
        if (unerased != 0) fail("a turned symbol left unerased");
        if (erased_after != 0) fail("erasure did not end after two agreeing references");
      end
      "header_slip": begin
        wait_delivered(want);
        if (chan.header_found(3, int'(cfg.hdr_thresh)))
          fail("the slip did not make the header miss");
        if (lost_pulses != 0) fail("lock lost on one missed header");
        if (!sf_payload.exists(3) || sf_erased_payload[3] > 2 * 500)
          fail("superframe with a slip in its header erased");
        $display("slip in a header: %0d payload symbols erased", sf_erased_payload[3]);
      end
      "header_miss": begin
        wait_delivered(want);
        if (lost_pulses != 0) fail("lock lost on one missed header");
        if (!sf_payload.exists(3) || sf_erased_payload[3] != 2 * PAYLOAD_PER_SF)
          fail("superframe with a missed header not erased whole");
        if (!sf_payload.exists(4) || sf_erased_payload[4] > 2 * 500)
          fail("superframe after the missed header erased");
      end
      "start_lanes": begin
        for (int lane = 1; lane < LANES; lane++) begin
          int c_now, c_next, ahead;
          while (started < lane) @(negedge clk);
          // Jump the stream so that the next header starts one lane further on.
          c_now  = chan.tx_count(0, int'(global_pos));
          c_next = chan.sf_start(chan.sf_num(c_now) + 1);
          ahead  = 16 * LANES + (chan.start0 + lane) % LANES;
          restart <= 1'b1;
          chan.jump_t.push_back(int'(global_pos));
          chan.jump_j.push_back(c_next - c_now - ahead);
          @(negedge clk);
          restart <= 1'b0;
        end
        while (started < LANES) @(negedge clk);
        foreach (lane_seen[i]) begin
          if (!lane_seen[i]) fail($sformatf("no superframe started at lane %0d", i));
        end
      end
      "pol_same": begin
        while (cycle < first_cycle + 2 * SF / LANES + 4 * DELAY) @(negedge clk);
        if (same_pulses < 2) fail("pol_same not reported for two headers");
        if (found_pulses != 0 || delivered != 0) fail("locked onto one polarization twice");
        if (status.lock) fail("lock with both outputs on tx X");
        $display("pol_same pulses: %0d", same_pulses);
      end
      "random_dense": wait_delivered(want);
      "patterns": begin
        int pattern_erased[3];
        wait_delivered(want);
        // every symbol a pattern leaves rotated must be erased
        pattern_erased = '{0, 0, 0};
        for (int j = 10; j < 40; j++)
        if (erased_at(0, chan.sf_start(2) + 64 * 100 + j)) pattern_erased[0]++;
        for (int j = 20; j < 64; j++)
        if (erased_at(0, chan.sf_start(2) + 64 * 200 + j)) pattern_erased[1]++;
        for (int j = 10; j < 30; j++)
        if (erased_at(1, chan.sf_start(2) + 64 * 300 + j)) pattern_erased[2]++;
        $display("patterns: %0d of 30, %0d of 44 and %0d of 20 symbols erased", pattern_erased[0],
                 pattern_erased[1], pattern_erased[2]);
        if (pattern_erased[0] != 30 || pattern_erased[1] != 44 || pattern_erased[2] != 20)
          fail("a slip pattern left symbols unerased");
        if (erased_at(
                1, chan.sf_start(2) + 64 * 400 + 10
            ) || erased_at(
                1, chan.sf_start(2) + 64 * 400 + 40
            ))
          fail("the weak slip was not localized");
      end
      "margin": begin
        int unerased[2];
        wait_delivered(want);
        unerased = '{0, 0};
        for (int j = 0; j < 64; j++) begin
          if (!erased_at(0, chan.sf_start(2) + 64 * 100 + j)) unerased[0]++;
          if (!erased_at(0, chan.sf_start(2) + 64 * 200 + j)) unerased[1]++;
        end
        $display("margin: %0d and %0d of 64 symbols left unerased", unerased[0], unerased[1]);
        if (unerased[0] != 64 - 2 * int'(cfg.erase_half))
          fail("the slip with its runner-up at the margin was not localized");
        if (unerased[1] != 0) fail("the slip with its runner-up below the margin was localized");
      end
      "foe_restart": begin
        int first_flag, last_flag, erased_after;
        wait_delivered(want);
        first_flag = chan.flag_lo[0] - chan.flag_lo[0] % LANES;
        first_flag = first_flag - chan.sf_pos(first_flag) % 64;
        last_flag = chan.flag_hi[0] + LANES;
        erased_after = 0;
        $display("foe restart: %0d of %0d payload symbols erased in superframe 2, %0d in 3",
                 sf_erased_payload[2], 2 * PAYLOAD_PER_SF, sf_erased_payload[3]);
        for (int c = first_flag; c < last_flag; c++)
        if (chan.is_payload(chan.sf_pos(c)) && !(erased_at(0, c) && erased_at(1, c))) begin
          fail($sformatf("s %0d under the flag left unerased", chan.sf_pos(c)));
          break;
        end
        for (int c = last_flag + 4 * 64; c < chan.sf_start(3); c++)
        if (chan.is_payload(chan.sf_pos(c)) && (erased_at(0, c) || erased_at(1, c))) erased_after++;
        if (erased_after != 0) fail("erasure did not end after two agreeing references");
      end
      "pilot_slip": begin
        wait_delivered(want);
        // The scoreboard fails on any symbol of either slip left wrong and unflagged. The
        // erasure must end with the interval closed by the first reference after the slip.
        for (int k = 0; k < 2; k++) begin
          int at;
          at = chan.sf_start(2) + 64 * (k == 0 ? 100 : 200);
          for (int c = at + 128; c < at + 192; c++) begin
            if (chan.is_payload(chan.sf_pos(c)) && erased_at(k, c)) begin
              fail($sformatf("tx %0d: erased past the second reference after the slip", k));
              break;
            end
          end
        end
      end
      "cdc_range": begin
        wait_delivered(want);
        if (lost_pulses != 1) fail("lock not lost exactly once at the move beyond the room");
        if (!sf_payload.exists(4) || sf_erased_payload[4] * 10 >= 2 * PAYLOAD_PER_SF)
          fail("no relock on superframe 4");
        if (sf_payload.exists(3)) fail("superframe 3 delivered while the search was in hunt");
      end
      default:
      if (cdc_size != 0) begin
        int erased_near;
        wait_delivered(want);
        if (lost_pulses != 0) fail("lock lost after the response move");
        if (!sf_payload.exists(2) || !sf_payload.exists(3)) fail("superframes 2 and 3 expected");
        erased_near = 0;
        for (int k = 0; k < 2; k++) begin
          for (int c = int'(cdc_at) - 3 * 64; c < int'(cdc_at) + 3 * 64; c++)
          if (chan.is_payload(chan.sf_pos(c)) && erased_at(k, c)) erased_near++;
        end
        $display("response move of %0d at lane %0d: %0d payload symbols erased near it, %0d later",
                 cdc_size, int'(cdc_at % LANES), erased_near, late_erased);
        if (erased_near < 2 * 6) fail("the window of the response move not erased");
        if (late_erased != 0) fail("payload erased three intervals after the response move");
      end else if (move_of(name) != 0 && move_followed(name)) begin
        int chance;
        int refs;
        int shift_c;
        chance = 0;
        refs = 0;
        shift_c = chan.jump_t[0];
        for (int t = shift_c; t < chan.sf_start(3); t++) begin
          if (chan.sf_pos(t) % 64 == 63) begin
            soft_sym_t sym;
            sym = chan.rx(0, t);
            refs++;
            if (sym.dec == chan.known[0][HDR_LEN+(chan.sf_pos(t)-HDR_LEN)/64]) chance++;
          end
        end
        $display("references after the move matching by chance: %0d of %0d", chance, refs);
        if (chance == 0) fail("stimulus has no reference matching by chance");
        wait_delivered(want);
        if (lost_pulses != 0) fail("lock lost after the move");
        if (!sf_payload.exists(2) || !sf_payload.exists(3)) fail("superframes 2 and 3 expected");
        $display("move: last erased payload %0d symbols after it, %0d erased after %0d",
                 last_erased_c - shift_c, late_erased, RELOCK);
        if (late_erased != 0) fail("payload erased after the relock time");
        // The switch of a move of d > 0 drops d symbols, which leave erased.
        for (int k = 0; k < 2 && realign_test; k++) begin
          int settle_erased, settle_payload, dropped;
          settle_erased  = 0;
          settle_payload = 0;
          for (int c = realign_f[k]; c < realign_c[k]; c++) begin
            if (chan.is_payload(chan.sf_pos(c))) settle_payload++;
            if (chan.is_payload(chan.sf_pos(c)) && erased_at(k, c)) settle_erased++;
          end
          dropped = (move_of(name) < 0) ? -move_of(name) : 0;
          $display("tx %0d: realigned from %0d symbols after the move, %0d erased after it", k,
                   realign_c[k] - shift_c, realign_erased[k]);
          if (realign_erased[k] > dropped)
            fail($sformatf("tx %0d: payload erased after the realigned range began", k));
          if (verbose) begin
            string pattern;
            pattern = "";
            for (int c = realign_f[k] - 130; c < realign_c[k] + 10; c++)
            pattern = {
              pattern, chan.is_payload(chan.sf_pos(c)) ? (erased_at(k, c) ? "e" : ".") : "|"
            };
            $display("tx %0d from f - 130: %s", k, pattern);
          end
          if (settle_erased != settle_payload)
            fail($sformatf("tx %0d: the settle window not erased whole", k));
        end
        for (int k = 0; k < 2; k++) begin
          int run_first, run_last, leaked;
          string where;
          leaked = leak_c[k].size();
          where = "";
          run_first = -SF;
          run_last = -SF;
          foreach (leak_c[k][j]) begin
            int c;
            c = leak_c[k][j];
            if (c > run_last + 2) run_first = c;
            run_last = c;
            if (run_last - run_first + 1 > 2 * 64)
              fail($sformatf(
                   "tx %0d: wrong unflagged run over two intervals at %0d", k, run_first - shift_c
                   ));
          end
          if (leaked != 0)
            where = $sformatf(
                ", from %0d to %0d after it", leak_c[k][0] - shift_c, leak_c[k][$] - shift_c
            );
          $display("tx %0d: %0d wrong unflagged symbols between the move and the relock%s", k,
                   leaked, where);
        end
      end else if (move_of(name) != 0) begin
        int leaked;
        wait_delivered(want);
        leaked = leak_c[0].size() + leak_c[1].size();
        $display("move of %0d: %0d wrong unflagged symbols before the next header", move_of(name),
                 leaked);
        if (!sf_payload.exists(2) || !sf_payload.exists(3)) fail("superframes 2 and 3 expected");
        if (sf_payload.exists(3) && sf_erased_payload[3] != 2 * PAYLOAD_PER_SF)
          fail("superframe after the move not erased whole");
        if (sf_payload.exists(4) || sf_payload.exists(5))
          fail("superframe delivered before the second header after the loss");
        if (!sf_payload.exists(6)) fail("no relock on superframe 6");
        if (lost_pulses != 1) fail("lock not lost exactly once");
      end else begin
        wait_good(want);
      end
    endcase

    if (count_check) begin
      for (int k = 0; k < 2; k++) begin
        for (int b = 0; b < 2; b++) begin
          int expected, at_edge;
          expected = reference.decisions(b, k, reference.count_from, reference.count_to);
          at_edge = reference.decisions(b, k, reference.count_from - LANES,
                                        reference.count_from + LANES) +
              reference.decisions(b, k, reference.count_to - LANES, reference.count_to + LANES);
          if (at_edge != 0) fail("a decision falls at the edge of the count window");
          if (count_seen[k][b] != expected)
            fail($sformatf(
                 "tx %0d: %0d %s counted, reference %0d",
                 k,
                 count_seen[k][b],
                 b ? "erasures" : "slips",
                 expected
                 ));
          $display("tx %0d: %0d %s counted, reference %0d", k, count_seen[k][b],
                   b ? "erasures" : "slips", expected);
        end
      end
      if (!window_done) fail("output never passed the count window");
      $display("clocks with two decisions counted: %0d", double_seen);
      if (LANES > 64 && (name == "slips" || name == "patterns") && double_seen == 0)
        fail("no clock with two decisions, so the count of two is untested");
    end

    if (name != "pol_same" && found_pulses == 0) fail("no lock_found pulse");
    if (name == "slips" && !status.swapped) fail("swap not reported");
    if (name == "skew_plus" && (status.skew[0] != -5'sd8 || status.skew[1] != 5'sd8))
      fail("skew status");
    if (name == "skew_minus" && (status.skew[0] != 5'sd8 || status.skew[1] != -5'sd8))
      fail("skew status");
    if (exact && slip_pulses == 0) fail("no slip pulse");
    $display("scenario %s: %0d superframes delivered in %0d cycles", name, delivered,
             cycle - first_cycle);
  endtask

  initial begin
    string list;
    int start_lane;
    int from;
    chan = new();
    errors = 0;
    cycle = 0;
    global_pos = 0;
    base_pos = 0;
    base_taken = 0;
    beats_out = 0;
    cur_valid = 0;
    cur_cut = 0;
    max_cycles = 1000;
    in_valid = 0;
    restart = 0;
    rst_n = 0;
    reset_request = 1;
    side = '0;
    if (!$value$plusargs("tests=%s", list)) list = "slips";
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("start_lane=%d", start_lane)) start_lane = 5;

    from = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        run_scenario(list.substr(from, i - 1), start_lane);
        start_lane = (start_lane + 7) % LANES;
        from = i + 1;
      end
    end

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
