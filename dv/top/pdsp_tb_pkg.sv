// Classes of the top-level testbench: scenario, drivers, monitor, scoreboard, coverage.
`timescale 1ps / 1ps
package pdsp_tb_pkg;
  import pdsp_pkg::*;

  // SCENARIO
  class pdsp_scenario;
    rand int if_mhz;  // transmit laser less local oscillator
    rand int lo_mhz;  // local oscillator part of the offset
    rand int linewidth_khz;  // both lasers together
    rand int cd_ps_nm;
    rand int dgd_ps;
    rand int rot_krad;
    rand int snr_centi_db;
    rand int ppm;
    rand int start_symbol;
    rand bit los_event;
    rand int slips;
    rand int rolloff_percent;

    int lanes;
    int seed;
    int superframes;
    int rot_angle_milli;  // Stokes angle at start in mrad, negative means random
    int y_off_until;
    int rms;
    int lo_share_percent;  // part of the linewidth in the local oscillator
    string folder;
    string root;
    string extra;

    // events, absolute transmit symbol index
    int slip_symbol[$];
    int slip_quadrants[$];
    int tx_step_symbol[$];
    int tx_step_mhz[$];
    int lo_step_symbol[$];
    int lo_step_mhz[$];
    int los_symbol[$];
    int los_length[$];

    // read back from the generator
    int clocks;
    int first_symbol;
    real ber_bound;
    real ber_theory;

    constraint c_channel {
      if_mhz inside {[-3500 : 3500]};
      lo_mhz inside {[-1000 : 1000]};
      linewidth_khz inside {[0 : 30500]};
      cd_ps_nm inside {[-20000 : 20000]};
      dgd_ps inside {[0 : 50]};
      rot_krad inside {[0 : 100]};
      snr_centi_db inside {[1200 : 1800]};
      ppm inside {[-100 : 100]};
      start_symbol inside {[600 : 65000]};
      slips inside {[0 : 3]};
      rolloff_percent inside {[5 : 20]};
    }

    function new(int lanes, int seed);
      this.lanes = lanes;
      this.seed = seed;
      superframes = 11;
      rot_angle_milli = -1;
      y_off_until = 0;
      rms = 24;
      lo_share_percent = 50;
      folder = "chan";
      extra = "";
      if (!$value$plusargs("root=%s", root)) root = "";
      set_quiet();
    endfunction

    // A calm channel that the directed tests start from.
    function void set_quiet();
      if_mhz = 200;
      lo_mhz = 0;
      linewidth_khz = 3050;
      cd_ps_nm = 0;
      dgd_ps = 0;
      rot_krad = 0;
      snr_centi_db = 1400;
      ppm = 0;
      start_symbol = 20000;
      los_event = 0;
      slips = 0;
      rolloff_percent = 10;
      rot_angle_milli = 0;
    endfunction

    // Events are placed from superframe 7 on, after acquisition.
    function void post_randomize();
      int symbol;
      slip_symbol.delete();
      slip_quadrants.delete();
      los_symbol.delete();
      los_length.delete();
      for (int i = 0; i < slips; i++) begin
        symbol = (7 + i % 2) * SF_LEN + HDR_LEN + 64 * ($urandom_range(2, 900)) +
            $urandom_range(0, 63);
        slip_symbol.push_back(symbol);
        slip_quadrants.push_back($urandom_range(0, 1) ? 1 : -1);
      end
      if (los_event) begin
        los_symbol.push_back(7 * SF_LEN + $urandom_range(1000, 40000));
        los_length.push_back($urandom_range(2000, 8000));
        superframes = superframes + 3;
      end
    endfunction

    function string event_list(int symbols[$], int values[$]);
      string text = "";
      foreach (symbols[i])
      text = {text, $sformatf("%s%0d:%0d", i ? "," : "", symbols[i], values[i])};
      return text;
    endfunction

    function string command();
      string text;
      text = $sformatf(
          "python3 -B %s/dv/chan/run.py --out %s --lanes %0d --superframes %0d --seed %0d --start-symbol %0d",
          root,
          folder,
          lanes,
          superframes,
          seed,
          start_symbol
      );
      text = {
        text,
        $sformatf(
            " --snr-db %0.2f --tx-mhz %0d --lo-mhz %0d --linewidth-khz %0d --cd %0d --dgd-ps %0d",
            snr_centi_db / 100.0,
            if_mhz + lo_mhz,
            lo_mhz,
            linewidth_khz,
            cd_ps_nm,
            dgd_ps
        )
      };
      text = {
        text,
        $sformatf(
            " --rot-krad %0d --ppm %0d --rolloff %0.2f --rms %0d --y-off-until %0d --lo-share %0.2f",
            rot_krad,
            ppm,
            rolloff_percent / 100.0,
            rms,
            y_off_until,
            lo_share_percent / 100.0
        )
      };
      if (rot_angle_milli >= 0)
        text = {text, $sformatf(" --rot-angle %0.3f", rot_angle_milli / 1000.0)};
      if (slip_symbol.size() != 0)
        text = {text, " --slip ", event_list(slip_symbol, slip_quadrants)};
      if (tx_step_symbol.size() != 0)
        text = {text, " --tx-step ", event_list(tx_step_symbol, tx_step_mhz)};
      if (lo_step_symbol.size() != 0)
        text = {text, " --lo-step ", event_list(lo_step_symbol, lo_step_mhz)};
      if (los_symbol.size() != 0) text = {text, " --los ", event_list(los_symbol, los_length)};
      text = {text, " --regs ", root, "/sw/pdsp_regs.h ", extra};
      return text;
    endfunction

    function void describe();
      $display(
          "scenario seed %0d lanes %0d: IF %0d MHz, LO %0d MHz, linewidth %0d kHz, CD %0d ps/nm, DGD %0d ps",
          seed, lanes, if_mhz, lo_mhz, linewidth_khz, cd_ps_nm, dgd_ps);
      $display("  rotation %0d krad/s, SNR %0.2f dB, %0d ppm, roll-off %0d%%, slips %0d, LOS %0d",
               rot_krad, snr_centi_db / 100.0, ppm, rolloff_percent, slip_symbol.size(),
               los_symbol.size());
    endfunction

    // Runs the channel generator and reads its summary back.
    task generate_channel();
      string text;
      string key;
      int status;
      int fd;
      int value;
      if (root == "") begin
        if (!$value$plusargs("root=%s", root)) root = "${root:?}";
      end
      text = command();
      $display("chan: %s", text);
      status = $system(text);
      if (status != 0) $fatal(1, "channel generator failed with status %0d", status);
      fd = $fopen({folder, "/meta.txt"}, "r");
      if (fd == 0) $fatal(1, "channel generator wrote no meta.txt");
      while ($fscanf(
          fd, "%s %d", key, value
      ) == 2) begin
        case (key)
          "clocks": clocks = value;
          "first_symbol": first_symbol = value;
          "ber_bound_e9": ber_bound = value * 1.0e-9;
          "ber_theory_e12": ber_theory = value * 1.0e-12;
          default: ;
        endcase
      end
      $fclose(fd);
      if (clocks == 0) $fatal(1, "meta.txt gives no clock count");
    endtask
  endclass

  // CONVERTER DRIVER
  class pdsp_adc_driver #(
      int LANES = 16
  );
    localparam int BYTES = 8 * LANES;
    virtual pdsp_tb_if #(LANES) vif;
    int fd;
    bit exhausted;
    bit running;
    longint clocks;

    function new(virtual pdsp_tb_if #(LANES) vif);
      this.vif = vif;
    endfunction

    function void open(string path);
      fd = $fopen(path, "rb");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      exhausted = 0;
      clocks = 0;
    endfunction

    // One record per clock: XI, XQ, YI, YQ, each 2*LANES bytes, sample 0 first.
    function void drive_next();
      logic [BYTES*8-1:0] record;
      int got;
      record = '0;
      if (running && !exhausted) begin
        got = $fread(record, fd);
        if (got != BYTES) begin
          exhausted = 1;
          record = '0;
        end else clocks++;
      end
      for (int j = 0; j < 2 * LANES; j++) begin
        vif.adc_xi[j] = record[(BYTES-1-j)*8+:8];
        vif.adc_xq[j] = record[(BYTES-1-2*LANES-j)*8+:8];
        vif.adc_yi[j] = record[(BYTES-1-4*LANES-j)*8+:8];
        vif.adc_yq[j] = record[(BYTES-1-6*LANES-j)*8+:8];
      end
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        drive_next();
      end
    endtask
  endclass

  // APB AGENT
  class pdsp_apb_agent #(
      int LANES = 16
  );
    virtual pdsp_tb_if #(LANES) vif;
    int unsigned map[string];
    semaphore bus;
    int accesses;

    function new(virtual pdsp_tb_if #(LANES) vif);
      this.vif = vif;
      bus = new(1);
    endfunction

    function void idle();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    function void load_map(string path);
      int fd;
      string name;
      int unsigned value;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open register list %s", path);
      while ($fscanf(fd, "%s %d", name, value) == 2) map[name] = value;
      $fclose(fd);
      if (map.size() == 0) $fatal(1, "register list %s is empty", path);
    endfunction

    function int unsigned addr(string name);
      if (!map.exists(name)) $fatal(1, "register header defines no %s", name);
      return map[name];
    endfunction

    function bit has(string name);
      return map.exists(name);
    endfunction

    function void setup(bit write, bit [PADDR_W-1:0] address, bit [31:0] wdata, bit [3:0] strobe);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = address;
      vif.pwdata = write ? wdata : 32'h0;
      vif.pstrb = write ? strobe : 4'h0;
      vif.pprot = 3'b000;
    endfunction

    // Access phase from the next falling edge until PREADY, sampled just after that edge.
    task finish(output bit [31:0] rdata, output bit slverr);
      int waited;
      @(negedge vif.clk);
      vif.penable = 1;
      waited = 0;
      forever begin
        #1;
        if (vif.pready) break;
        waited++;
        if (waited > 64) $fatal(1, "APB access to 0x%03x got no PREADY in 64 clocks", vif.paddr);
        @(negedge vif.clk);
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      accesses++;
    endtask

    // Setup phase in the clock after the call's first falling edge, then access phase.
    task access (input bit write, input bit [PADDR_W-1:0] address, input bit [31:0] wdata,
                 input bit [3:0] strobe, output bit [31:0] rdata, output bit slverr);
      bus.get(1);
      @(negedge vif.clk);
      setup(write, address, wdata, strobe);
      finish(rdata, slverr);
      @(negedge vif.clk);
      idle();
      bus.put(1);
    endtask

    // A write and a read back to back, the read's setup phase in the clock after the write.
    task write_then_read(input bit [PADDR_W-1:0] write_address, input bit [31:0] wdata,
                         input bit [PADDR_W-1:0] read_address, output bit [31:0] rdata,
                         output bit slverr);
      bit [31:0] ignored;
      bit write_error;
      bus.get(1);
      @(negedge vif.clk);
      setup(1, write_address, wdata, 4'hf);
      finish(ignored, write_error);
      @(negedge vif.clk);
      setup(0, read_address, 32'h0, 4'h0);
      finish(rdata, slverr);
      @(negedge vif.clk);
      idle();
      bus.put(1);
      if (write_error) $error("APB write to 0x%03x gave PSLVERR", write_address);
    endtask

    // Address writes and data reads back to back, four clocks per word, for the
    // capture RAM: each read's setup phase is in the clock of the read pulse.
    task read_words(input bit [PADDR_W-1:0] address_reg, input bit [PADDR_W-1:0] data_reg,
                    input int first, input int count, output bit [31:0] words[]);
      bit [31:0] ignored;
      bit slverr;
      words = new[count];
      bus.get(1);
      for (int i = 0; i < count; i++) begin
        @(negedge vif.clk);
        setup(1, address_reg, 32'(first + i), 4'hf);
        finish(ignored, slverr);
        if (slverr) $error("APB write to 0x%03x gave PSLVERR", address_reg);
        @(negedge vif.clk);
        setup(0, data_reg, 32'h0, 4'h0);
        finish(words[i], slverr);
        if (slverr) $error("APB read of 0x%03x gave PSLVERR", data_reg);
      end
      @(negedge vif.clk);
      idle();
      bus.put(1);
    endtask

    task write(string name, bit [31:0] data);
      bit [31:0] rdata;
      bit slverr;
      access (1, PADDR_W'(addr(name)), data, 4'hf, rdata, slverr);
      if (slverr) $error("APB write to %s gave PSLVERR", name);
    endtask

    task read(string name, output bit [31:0] data);
      bit slverr;
      access (0, PADDR_W'(addr(name)), 32'h0, 4'h0, data, slverr);
      if (slverr) $error("APB read of %s gave PSLVERR", name);
    endtask
  endclass

  // SCOREBOARD
  typedef struct {
    int tx_index;
    int errors;
    int bits;
    int erased;
    int rotated_intervals;
    bit truncated_flag;
  } sf_result_t;

  class pdsp_scoreboard #(
      int LANES = 16
  );
    // transmitted payload, (superframe, polarization, symbol) of {b1, b0}
    byte unsigned tx[];
    int tx_superframes;
    int payload_s[PAYLOAD_PER_SF];  // superframe index of each payload symbol

    // superframe being received
    logic signed [OLLR_W-1:0] llr0[2][PAYLOAD_PER_SF];
    logic signed [OLLR_W-1:0] llr1[2][PAYLOAD_PER_SF];
    bit erase[2][PAYLOAD_PER_SF];
    int count;
    bit in_superframe;
    bit cut_pending;  // a reset cut the stream since the last superframe
    bit flag_due;  // the next superframe must carry tuser[1]
    bit flag_seen;
    bit lock_lost;  // frame lock was lost since the last superframe

    // injected events, absolute transmit symbol index
    int event_symbol[$];
    string event_kind[$];
    int event_outcome[$];  // 0 not seen, 1 corrected, 2 flagged, 3 missed

    // stretches left out of the error count, absolute transmit symbols, end exclusive
    int skip_from[$];
    int skip_to[$];

    sf_result_t results[$];
    int last_tx;
    int errors;
    longint bits;
    longint erased;
    longint symbols;
    int superframes;
    int failures;
    int silent_runs;
    int truncated_seen;
    int closed_by_overflow;
    int beats;
    real erase_limit;

    function new();
      int p;
      p = 0;
      for (int s = 0; s < SF_LEN; s++) begin
        if (sym_class(sf_index_t'(s)) == SYM_PAYLOAD) begin
          payload_s[p] = s;
          p++;
        end
      end
      if (p != PAYLOAD_PER_SF) $fatal(1, "payload table holds %0d symbols", p);
      last_tx = -1;
      erase_limit = 0.02;
    endfunction

    function void load(string path, int superframes);
      int fd;
      int c;
      tx_superframes = superframes;
      tx = new[superframes * 2 * PAYLOAD_PER_SF];
      fd = $fopen(path, "rb");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      foreach (tx[i]) begin
        c = $fgetc(fd);
        if (c < 0) $fatal(1, "%s ends after %0d bytes", path, i);
        tx[i] = byte'(c);
      end
      $fclose(fd);
    endfunction

    function void add_event(int symbol, string kind);
      event_symbol.push_back(symbol);
      event_kind.push_back(kind);
      event_outcome.push_back(0);
    endfunction

    function void fail(string text);
      failures++;
      $error("%s", text);
    endfunction

    function byte unsigned tx_bits(int sf, int pol, int p);
      return tx[(sf*2+pol)*PAYLOAD_PER_SF+p];
    endfunction

    // Turns {b1, b0} by q quadrants counterclockwise.
    static function byte unsigned rotate(byte unsigned bits, int q);
      byte unsigned quadrant;
      quadrant = {6'd0, bits[1], bits[1] ^ bits[0]};
      quadrant = (quadrant + byte'(q)) & 3;
      return {6'd0, quadrant[1], quadrant[1] ^ quadrant[0]};
    endfunction

    // A reset ends the stream without tlast; the partial superframe is dropped.
    function void reset_cut(bit flag_expected);
      if (in_superframe) $display("scoreboard: superframe cut by reset after %0d symbols", count);
      if (in_superframe && flag_expected) flag_due = 1;
      in_superframe = 0;
      count = 0;
      cut_pending = 1;
    endfunction

    function void beat(logic [2*LANES*SLOT_W-1:0] data, logic [2*LANES*2-1:0] keep, logic last,
                       logic [1:0] user);
      int kept_x;
      int kept_y;
      logic [SLOT_W-1:0] slot;
      beats++;

      // slot checks
      kept_x = 0;
      kept_y = 0;
      for (int k = 0; k < 2 * LANES; k++) begin
        if (keep[2*k] != keep[2*k+1]) fail($sformatf("tkeep splits slot %0d", k));
        if (keep[2*k]) begin
          if (k < LANES) begin
            if (k != kept_x) fail($sformatf("tkeep X not contiguous at slot %0d", k));
            kept_x++;
          end else begin
            if (k - LANES != kept_y) fail($sformatf("tkeep Y not contiguous at slot %0d", k));
            kept_y++;
          end
        end
      end
      if (kept_x != kept_y) fail($sformatf("beat keeps %0d X and %0d Y symbols", kept_x, kept_y));

      // an overflow closes its superframe with an empty tlast beat
      if (kept_x == 0) begin
        if (!last || user != 0 || data != 0)
          fail("empty beat that is not an overflow closing beat");
        else if (!in_superframe) fail("overflow closing beat outside a superframe");
        else begin
          $display("scoreboard: superframe closed by overflow after %0d symbols", count);
          closed_by_overflow++;
          flag_due = 1;
          cut_pending = 1;
        end
        in_superframe = 0;
        count = 0;
        return;
      end
      if (kept_x < LANES && !last)
        fail($sformatf("partial beat of %0d symbols without tlast", kept_x));

      if (user[0]) begin
        if (in_superframe && !user[1])
          fail($sformatf("tuser[0] after %0d symbols of a superframe", count));
        if (in_superframe && user[1])
          $display("scoreboard: superframe truncated after %0d symbols", count);
        in_superframe = 1;
        count = 0;
        flag_seen = user[1];
        if (user[1]) truncated_seen++;
      end else begin
        if (user[1]) fail("tuser[1] outside the first beat of a superframe");
        if (!in_superframe) begin
          fail("beat outside a superframe");
          return;
        end
      end

      for (int k = 0; k < kept_x; k++) begin
        for (int pol = 0; pol < 2; pol++) begin
          slot = data[(pol*LANES+k)*SLOT_W+:SLOT_W];
          if (slot[SLOT_W-1:11] != 0) fail("slot bits 15:11 not zero");
          if (slot[SLOT_ERASE_BIT] && slot[9:0] != 0) fail("erased symbol with nonzero LLR");
          if (count < PAYLOAD_PER_SF) begin
            llr0[pol][count]  = slot[SLOT_LLR0_LSB+:OLLR_W];
            llr1[pol][count]  = slot[SLOT_LLR1_LSB+:OLLR_W];
            erase[pol][count] = slot[SLOT_ERASE_BIT];
          end
        end
        count++;
      end

      if (last) begin
        if (count != PAYLOAD_PER_SF)
          fail($sformatf(
               "superframe carries %0d payload symbols per polarization, not %0d",
               count,
               PAYLOAD_PER_SF
               ));
        else score();
        in_superframe = 0;
        count = 0;
        cut_pending = 0;
      end else if (count > PAYLOAD_PER_SF) begin
        fail($sformatf("superframe runs past %0d symbols without tlast", PAYLOAD_PER_SF));
        in_superframe = 0;
        count = 0;
      end
    endfunction

    static function byte unsigned decide(logic signed [OLLR_W-1:0] l0,
                                         logic signed [OLLR_W-1:0] l1);
      return {6'd0, l1 < 0, l0 < 0};
    endfunction

    // Finds the transmitted superframe by the fewest bit errors over the first symbols.
    function int align();
      int best;
      int best_errors;
      int errs;
      int used;
      byte unsigned rx;
      byte unsigned t;
      best = -1;
      best_errors = 1 << 30;
      for (int sf = 0; sf < tx_superframes; sf++) begin
        errs = 0;
        used = 0;
        for (int p = 0; p < PAYLOAD_PER_SF && used < 2000; p++) begin
          if (erase[0][p] || erase[1][p]) continue;
          for (int pol = 0; pol < 2; pol++) begin
            rx = decide(llr0[pol][p], llr1[pol][p]);
            t  = tx_bits(sf, pol, p);
            errs += int'(rx[0] != t[0]) + int'(rx[1] != t[1]);
          end
          used++;
        end
        if (used >= 200 && errs < best_errors) begin
          best_errors = errs;
          best = sf;
        end
      end
      if (best >= 0 && best_errors > used_bits_limit()) best = -1;
      return best;
    endfunction

    function int used_bits_limit();
      return 4 * 2000 / 5;  // a fifth of the 4,000 bits compared
    endfunction

    // Interval m holds the symbols with s / 64 = m, closed by the reference at 64m + 63.
    function bit in_event_window(int sf, int interval);
      int symbol;
      foreach (skip_from[i]) begin
        if (sf * SF_LEN + 64 * interval + 63 >= skip_from[i] &&
            sf * SF_LEN + 64 * interval < skip_to[i])
          return 1;
      end
      for (int i = 0; i < event_symbol.size(); i++) begin
        symbol = event_symbol[i] - sf * SF_LEN;
        if (symbol < 0 || symbol >= SF_LEN) continue;
        if (interval == symbol / 64 || interval == symbol / 64 + 1) return 1;
      end
      return 0;
    endfunction

    function void score();
      sf_result_t r;
      int match[2][4];
      int live;
      int pol_live;
      int interval;
      int best_q;
      int run_length;
      int event_at;
      byte unsigned rx[2];
      byte unsigned t[2];
      int interval_errors;
      int interval_bits;
      int interval_erased;
      bit rotated[1024];
      bit erased_interval[1024];

      r.tx_index = align();
      r.truncated_flag = flag_seen;
      if (r.tx_index < 0) begin
        r.tx_index = (last_tx >= 0) ? last_tx + 1 : -1;
        if (r.tx_index < 0 || r.tx_index >= tx_superframes) begin
          fail("delivered superframe matches no transmitted superframe");
          return;
        end
      end
      if (last_tx >= 0 && r.tx_index <= last_tx)
        fail($sformatf("superframe %0d delivered again after %0d", r.tx_index, last_tx));
      if (last_tx >= 0 && r.tx_index != last_tx + 1 && !flag_seen && !cut_pending && !lock_lost)
        fail($sformatf("superframe %0d follows %0d with no truncation flag", r.tx_index, last_tx));
      if (last_tx >= 0 && r.tx_index == last_tx + 1 && flag_seen && !cut_pending)
        fail($sformatf("superframe %0d flags a truncation but none was lost", r.tx_index));
      if (flag_due && !flag_seen)
        fail($sformatf("superframe %0d after a cut by the datapath reset lacks tuser[1]", r.tx_index
             ));
      flag_due  = 0;
      lock_lost = 0;
      last_tx   = r.tx_index;

      // errors and rotation per reference interval, each polarization on its own
      foreach (rotated[m]) begin
        rotated[m] = 0;
        erased_interval[m] = 0;
      end
      r.errors = 0;
      r.bits = 0;
      r.erased = 0;
      r.rotated_intervals = 0;
      foreach (match[pol, q]) match[pol][q] = 0;
      interval_errors = 0;
      interval_bits = 0;
      interval_erased = 0;
      interval = payload_s[0] / 64;
      for (int p = 0; p <= PAYLOAD_PER_SF; p++) begin
        if (p == PAYLOAD_PER_SF || payload_s[p] / 64 != interval) begin
          live = 0;
          for (int pol = 0; pol < 2; pol++) begin
            pol_live = match[pol][0] + match[pol][1] + match[pol][2] + match[pol][3];
            live += pol_live;
            best_q = 0;
            for (int q = 1; q < 4; q++) if (match[pol][q] > match[pol][best_q]) best_q = q;
            if (pol_live >= 16 && best_q != 0 && match[pol][best_q] * 2 > pol_live)
              rotated[interval] = 1;
          end
          erased_interval[interval] = interval_erased > live;
          if (rotated[interval]) r.rotated_intervals++;
          if (!in_event_window(r.tx_index, interval)) begin
            r.errors += interval_errors;
            r.bits += interval_bits;
          end
          if (p == PAYLOAD_PER_SF) break;
          interval = payload_s[p] / 64;
          foreach (match[pol, q]) match[pol][q] = 0;
          interval_errors = 0;
          interval_bits   = 0;
          interval_erased = 0;
        end
        for (int pol = 0; pol < 2; pol++) begin
          if (erase[pol][p]) begin
            r.erased++;
            interval_erased++;
            continue;
          end
          rx[pol] = decide(llr0[pol][p], llr1[pol][p]);
          t[pol]  = tx_bits(r.tx_index, pol, p);
          interval_errors += int'(rx[pol][0] != t[pol][0]) + int'(rx[pol][1] != t[pol][1]);
          interval_bits += 2;
          for (int q = 0; q < 4; q++) if (rx[pol] == rotate(t[pol], q)) match[pol][q]++;
        end
      end

      // A rotated run may last two intervals. Outside the windows of injected events it
      // is a slip the receiver made itself, which is reported but allowed.
      run_length = 0;
      for (int m = 2; m < 1024; m++) begin
        if (rotated[m]) begin
          run_length++;
          if (!in_event_window(r.tx_index, m)) begin
            silent_runs++;
            $display("scoreboard: superframe %0d interval %0d leaves rotated and unflagged",
                     r.tx_index, m);
          end
          if (run_length > 2)
            fail($sformatf(
                 "superframe %0d interval %0d rotated and unflagged for %0d intervals",
                 r.tx_index,
                 m,
                 run_length
                 ));
        end else run_length = 0;
      end

      // outcome of each injected event in this superframe
      for (int i = 0; i < event_symbol.size(); i++) begin
        event_at = event_symbol[i] - r.tx_index * SF_LEN;
        if (event_at < 0 || event_at >= SF_LEN) continue;
        interval = event_at / 64;
        if (interval + 2 >= 1024) continue;
        if (rotated[interval+2] || rotated[interval+3]) event_outcome[i] = 3;
        else if (erased_interval[interval+2]) event_outcome[i] = 2;
        else event_outcome[i] = 1;
        if (event_outcome[i] == 3)
          $display(
              "MISS %s at symbol %0d of superframe %0d: rotated after the second pilot",
              event_kind[i],
              event_at,
              r.tx_index
          );
      end

      errors += r.errors;
      bits += r.bits;
      erased += r.erased;
      symbols += 2 * PAYLOAD_PER_SF;
      superframes++;
      results.push_back(r);
      $display(
          "scoreboard: superframe %0d: %0d errors in %0d bits, %0d erased, %0d rotated intervals%s",
          r.tx_index, r.errors, r.bits, r.erased, r.rotated_intervals,
          r.truncated_flag ? ", truncation flag" : "");
    endfunction

    function real ber();
      return bits == 0 ? 1.0 : real'(errors) / real'(bits);
    endfunction

    // Final figures against the test's limits.
    function void check(int need_superframes, real ber_limit);
      real erased_fraction;
      erased_fraction = symbols == 0 ? 1.0 : real'(erased) / real'(symbols);
      $display(
          "scoreboard: %0d superframes, %0d errors in %0d bits (BER %0.3e, limit %0.3e), %0.4f erased (limit %0.4f)",
          superframes, errors, bits, ber(), ber_limit, erased_fraction, erase_limit);
      for (int i = 0; i < event_symbol.size(); i++)
      $display(
          "scoreboard: event %s at symbol %0d: %s",
          event_kind[i],
          event_symbol[i],
          event_outcome[i] == 1 ? "corrected" : event_outcome[i] == 2 ? "flagged" :
                 event_outcome[i] == 3 ? "missed" : "not delivered"
      );
      if (superframes < need_superframes)
        fail($sformatf("%0d superframes scored, %0d needed", superframes, need_superframes));
      if (ber() > ber_limit) fail($sformatf("BER %0.3e above %0.3e", ber(), ber_limit));
      if (erased_fraction > erase_limit)
        fail($sformatf("erased fraction %0.4f above %0.4f", erased_fraction, erase_limit));
    endfunction
  endclass

  // AXI4-STREAM MONITOR AND FEC MODEL
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,  // random stalls within the FEC contract
    READY_LIMIT,   // from a drained bucket, every stall the contract allows until tlast
    READY_HOLD,    // tready low until released
    READY_BEYOND   // one stall past the contract
  } ready_mode_e;

  class pdsp_axis_monitor #(
      int LANES = 16
  );
    virtual pdsp_tb_if #(LANES) vif;
    pdsp_scoreboard #(LANES) sb;
    ready_mode_e mode;
    int stall_percent;
    int bucket;  // stalled clocks less 0.024 per clock, in thousandths
    int beyond_left;
    longint stalled;
    longint clocks;
    longint beats;
    int max_bucket;
    bit limit_active;

    function new(virtual pdsp_tb_if #(LANES) vif, pdsp_scoreboard#(LANES) sb);
      this.vif = vif;
      this.sb = sb;
      mode = READY_ALWAYS;
      stall_percent = 30;
      vif.tready = 1;
    endfunction

    // The contract: at most 65 + 0.024 t clocks with tready low in any t clocks.
    function bit allowed();
      int level;
      level = (bucket > 0) ? bucket : 0;
      return level + 1000 - 24 <= 65000;
    endfunction

    function bit want_stall();
      case (mode)
        READY_RANDOM: return allowed() && ($urandom_range(0, 99) < stall_percent);
        READY_LIMIT: return limit_active && allowed();
        READY_HOLD: return 1;
        READY_BEYOND: begin
          if (beyond_left > 0) begin
            beyond_left--;
            return 1;
          end
          return 0;
        end
        default: return 0;
      endcase
    endfunction

    function void step();
      bit ready;
      ready = !want_stall();
      vif.tready = ready;
      clocks++;
      bucket = ((bucket > 0) ? bucket : 0) + (ready ? 0 : 1000) - 24;
      if (!ready) stalled++;
      if (bucket > max_bucket) max_bucket = bucket;
      if (vif.rst_n && vif.tvalid && ready) begin
        if (vif.tuser[0] && bucket <= 0) limit_active = 1;
        if (vif.tlast) limit_active = 0;
        beats++;
        sb.beat(vif.tdata, vif.tkeep, vif.tlast, vif.tuser);
      end
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        step();
      end
    endtask
  endclass

  // COVERAGE
  class pdsp_coverage;
    int if_mhz;
    int cd_ps_nm;
    int dgd_ps;
    int rot_krad;
    int snr_centi_db;
    int ppm;
    int lanes;
    int event_kind;  // 0 slip in an interval, 1 slip on a pilot, 2 frequency step
    int outcome;
    int ready_mode;
    int reset_kind;  // 0 none, 1 i_rst_n, 2 datapath
    bit under_stall;

    covergroup cg_channel;
      cp_if: coverpoint if_mhz {
        bins low = {[-999 : 999]};
        bins mid_neg = {[-3499 : -1000]};
        bins mid_pos = {[1000 : 3499]};
        bins edge_neg = {[-4000 : -3500]};
        bins edge_pos = {[3500 : 4000]};
      }
      cp_cd: coverpoint cd_ps_nm {
        bins zero = {0};
        bins neg = {[-20000 : -1]};
        bins pos_low = {[1 : 10000]};
        bins pos_high = {[10001 : 20000]};
      }
      cp_dgd: coverpoint dgd_ps {bins zero = {0}; bins low = {[1 : 25]}; bins high = {[26 : 50]};}
      cp_rot: coverpoint rot_krad {
        bins stat = {0}; bins slow = {[1 : 50]}; bins fast = {[51 : 100]};
      }
      cp_snr: coverpoint snr_centi_db {
        bins low = {[0 : 1199]}; bins mid = {[1200 : 1499]}; bins high = {[1500 : 3000]};
      }
      cp_ppm: coverpoint ppm {bins neg = {[-100 : -1]}; bins zero = {0}; bins pos = {[1 : 100]};}
      cp_lanes: coverpoint lanes {bins l16 = {16}; bins l80 = {80};}
      x_if_cd: cross cp_if, cp_cd;
      x_rot_dgd: cross cp_rot, cp_dgd;
    endgroup

    covergroup cg_event;
      cp_kind: coverpoint event_kind {bins slip = {0}; bins slip_pilot = {1}; bins step = {2};}
      cp_outcome: coverpoint outcome {bins corrected = {1}; bins flagged = {2};}
      x_kind_outcome: cross cp_kind, cp_outcome;
    endgroup

    covergroup cg_stream;
      cp_mode: coverpoint ready_mode {
        bins no_stall = {0}; bins rand_stall = {1}; bins at_limit = {2}; bins past_limit = {4};
      }
      cp_reset: coverpoint reset_kind {bins none = {0}; bins chip = {1}; bins datapath = {2};}
      cp_stall: coverpoint under_stall;
      x_reset_stall: cross cp_reset, cp_stall;
    endgroup

    function new();
      cg_channel = new;
      cg_event   = new;
      cg_stream  = new;
    endfunction

    function void sample_scenario(pdsp_scenario sc);
      if_mhz = sc.if_mhz;
      cd_ps_nm = sc.cd_ps_nm;
      dgd_ps = sc.dgd_ps;
      rot_krad = sc.rot_krad;
      snr_centi_db = sc.snr_centi_db;
      ppm = sc.ppm;
      lanes = sc.lanes;
      cg_channel.sample();
    endfunction

    function void sample_event(int kind, int result);
      event_kind = kind;
      outcome = result;
      cg_event.sample();
    endfunction

    function void sample_stream(int mode, int reset, bit stall);
      ready_mode  = mode;
      reset_kind  = reset;
      under_stall = stall;
      cg_stream.sample();
    endfunction
  endclass

endpackage
