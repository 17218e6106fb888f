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
    int acq_extra;  // superframes that the carrier measurement adds to acquisition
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
    int slip_pol[$];  // 0 both, 1 X only, 2 Y only, both where the list is short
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
      // The scan stage measures the carrier for 2^12 + 26 clocks (the sequencer section),
      // up to two superframes at 16 lanes and six at 80, so events and the end of the run
      // move by the superframes beyond the first two.
      acq_extra = (4122 * lanes + SF_LEN - 1) / SF_LEN - 2;
      if (acq_extra < 0) acq_extra = 0;
      superframes = 11 + acq_extra;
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

    // Events are placed from superframe 7 + acq_extra on, after acquisition.
    function void post_randomize();
      int symbol;
      slip_symbol.delete();
      slip_quadrants.delete();
      slip_pol.delete();
      los_symbol.delete();
      los_length.delete();
      for (int i = 0; i < slips; i++) begin
        symbol = (7 + acq_extra + i % 2) * SF_LEN + HDR_LEN + 64 * ($urandom_range(2, 900)) +
            $urandom_range(0, 63);
        slip_symbol.push_back(symbol);
        slip_quadrants.push_back($urandom_range(0, 1) ? 1 : -1);
      end
      if (los_event) begin
        los_symbol.push_back((7 + acq_extra) * SF_LEN + $urandom_range(1000, 40000));
        los_length.push_back($urandom_range(2000, 8000));
        // The specification states no acquisition time, and reacquisition after LOS
        // took close to six superframes in one draw, so the run goes on eight more.
        superframes = superframes + 8;
      end
      lo_share_percent = $urandom_range(0, 100);
    endfunction

    function string event_list(int symbols[$], int values[$]);
      string text = "";
      foreach (symbols[i])
      text = {text, $sformatf("%s%0d:%0d", i ? "," : "", symbols[i], values[i])};
      return text;
    endfunction

    // Slips of both transmit polarizations go to --slip, slips of one to --slip-x or --slip-y.
    function string slip_option(int pol);
      int symbols[$];
      int values[$];
      foreach (slip_symbol[i]) begin
        if ((i < slip_pol.size() ? slip_pol[i] : 0) == pol) begin
          symbols.push_back(slip_symbol[i]);
          values.push_back(slip_quadrants[i]);
        end
      end
      if (symbols.size() == 0) return "";
      return {pol == 0 ? " --slip " : pol == 1 ? " --slip-x " : " --slip-y ", event_list(symbols, values)};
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
      for (int pol = 0; pol < 3; pol++) text = {text, slip_option(pol)};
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
      $display(
          "  rotation %0d krad/s, SNR %0.2f dB, %0d ppm, roll-off %0d%%, slips %0d, LOS %0d, LO share %0d%%",
          rot_krad, snr_centi_db / 100.0, ppm, rolloff_percent, slip_symbol.size(),
          los_symbol.size(), lo_share_percent);
    endfunction

    // Runs the channel generator and reads its summary back.
    task generate_channel();
      string text;
      string key;
      int status;
      int fd;
      string value;
      if (root == "") begin
        if (!$value$plusargs("root=%s", root)) root = "${root:?}";
      end
      text = command();
      $display("chan: %s", text);
      status = $system(text);
      if (status != 0) $fatal(1, "channel generator failed with status %0d", status);
      fd = $fopen({folder, "/meta.txt"}, "r");
      if (fd == 0) $fatal(1, "channel generator wrote no meta.txt");
      ber_bound = -1.0;
      while ($fscanf(
          fd, "%s %s", key, value
      ) == 2) begin
        case (key)
          "clocks": clocks = value.atoi();
          "first_symbol": first_symbol = value.atoi();
          "ber_bound": ber_bound = value.atoreal();
          "ber_theory": ber_theory = value.atoreal();
          default: ;
        endcase
      end
      $fclose(fd);
      if (clocks == 0) $fatal(1, "meta.txt gives no clock count");
      if (ber_bound < 0.0) $fatal(1, "meta.txt gives no BER bound");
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

    localparam byte unsigned ERROR_ERASED = 4;
    localparam byte unsigned ERROR_ABSENT = 5;
    localparam int RUN_WINDOW = 8;  // unerased symbols
    localparam int RUN_HITS = 6;
    localparam int RUN_LIMIT = 2 * PILOT_PERIOD;
    localparam int RUN_BREAK = PILOT_PERIOD - 1;  // erased payload symbols that end a run

    // superframe being received
    logic signed [OLLR_W-1:0] llr0[2][PAYLOAD_PER_SF];
    logic signed [OLLR_W-1:0] llr1[2][PAYLOAD_PER_SF];
    bit erase[2][PAYLOAD_PER_SF];
    int count;
    bit in_superframe;
    bit cut_pending;  // a reset cut the stream since the last superframe
    bit flag_due;  // the next superframe must carry tuser[1]
    bit flag_seen;

    // Frame lock losses, in monitor clocks. A loss explains a gap after the superframe
    // during which it was reported. It can be reported while the superframe before is
    // still in the elastic buffer, so a loss up to LOSS_LEAD clocks ahead of the first
    // beat still counts.
    localparam int LOSS_LEAD = SF_LEN / (4 * LANES);
    longint now;
    longint lock_loss_at[$];
    longint start_at;  // first beat of the superframe being received
    longint last_start_at;  // first beat of the last superframe scored

    // injected events, absolute transmit symbol index, and the first and last symbol an
    // event can reach when the CD filter spreads it
    int event_symbol[$];
    int event_first[$];
    int event_last[$];
    string event_kind[$];  // slip, tx step or lo step
    string event_detail[$];  // turn, polarization and place, or size
    int event_outcome[$];  // 0 not seen, 1 corrected, 2 flagged, 3 missed
    longint event_settled[$];  // laser step: symbol from which the estimate holds, -1 none
    longint event_miss_at[$];  // first wrong symbol in the span
    int event_erased_after[$];  // payload symbols erased past their own second pilot
    int event_miss_pol[$];
    string event_miss_cause[$];

    // wrong runs in the order found
    longint run_first[$];
    longint run_last[$];
    int run_pol[$];
    int run_q[$];  // most common turn
    int run_turned[$];  // symbols with that turn
    int run_wrong[$];
    int run_owner[$];  // event whose span holds the first symbol, -1 for a receiver slip
    int receiver_slips;  // wrong runs and garbled intervals outside every span
    int receiver_erasures;  // erased stretches that start outside every span

    // garbled intervals, by the start of the interval
    longint garbled_at[$];
    int garbled_pol[$];
    int garbled_wrong[$];
    int garbled_live[$];

    // quadrant error of every delivered payload symbol, by (superframe, polarization, index)
    byte unsigned symbol_error[];
    byte unsigned symbol_rx[];  // decided {b1, b0} of every unerased symbol
    bit symbol_in_run[];
    int payload_p[SF_LEN];  // payload index of each s, -1 for header and pilots
    longint rotation_free_from;  // no rotated symbol allowed from here on, -1 for none
    bit fail_on_miss;
    bit finished;
    int runs;
    int long_runs;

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
    int acq_extra;  // superframes that the carrier measurement adds to acquisition
    int failures;
    bit collect;  // failures are expected, print them without $error
    string failure_text[$];
    int silent_runs;
    int truncated_seen;
    int closed_by_overflow;
    int beats;
    real erase_limit;

    function new();
      int p;
      p = 0;
      for (int s = 0; s < SF_LEN; s++) begin
        payload_p[s] = -1;
        if (sym_class(sf_index_t'(s)) == SYM_PAYLOAD) begin
          payload_s[p] = s;
          payload_p[s] = p;
          p++;
        end
      end
      if (p != PAYLOAD_PER_SF) $fatal(1, "payload table holds %0d symbols", p);
      last_tx = -1;
      erase_limit = 0.02;
      rotation_free_from = -1;
      fail_on_miss = 1;
    endfunction

    function void init(int superframes);
      tx_superframes = superframes;
      tx = new[superframes * 2 * PAYLOAD_PER_SF];
      symbol_error = new[superframes * 2 * PAYLOAD_PER_SF];
      symbol_rx = new[superframes * 2 * PAYLOAD_PER_SF];
      symbol_in_run = new[superframes * 2 * PAYLOAD_PER_SF];
      foreach (symbol_error[i]) symbol_error[i] = ERROR_ABSENT;
    endfunction

    function void load(string path, int superframes);
      int fd;
      int c;
      init(superframes);
      fd = $fopen(path, "rb");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      foreach (tx[i]) begin
        c = $fgetc(fd);
        if (c < 0) $fatal(1, "%s ends after %0d bytes", path, i);
        tx[i] = byte'(c);
      end
      $fclose(fd);
    endfunction

    function void add_event(int symbol, string kind, int spread = 0, string detail = "");
      event_detail.push_back(detail);
      event_symbol.push_back(symbol);
      event_first.push_back(symbol - spread);
      event_last.push_back(symbol + spread);
      event_kind.push_back(kind);
      event_outcome.push_back(0);
      event_settled.push_back(-1);
      event_miss_at.push_back(-1);
      event_miss_pol.push_back(-1);
      event_miss_cause.push_back("");
      event_erased_after.push_back(0);
    endfunction

    function void fail(string text);
      failures++;
      failure_text.push_back(text);
      if (collect) $display("scoreboard failure: %s", text);
      else $error("%s", text);
    endfunction

    function void note_lock_loss();
      lock_loss_at.push_back(now);
    endfunction

    function bit loss_explains_gap();
      foreach (lock_loss_at[i])
      if (lock_loss_at[i] >= last_start_at - LOSS_LEAD && lock_loss_at[i] < start_at) return 1;
      return 0;
    endfunction

    function byte unsigned tx_bits(int sf, int pol, int p);
      return tx[(sf*2+pol)*PAYLOAD_PER_SF+p];
    endfunction

    static function byte unsigned quadrant(byte unsigned bits);
      return {6'd0, bits[1], bits[1] ^ bits[0]};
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
        start_at = now;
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
      // a match needs fewer errors than a fifth of the bits compared
      if (best >= 0 && best_errors * 5 > 4 * used) best = -1;
      return best;
    endfunction

    // Interval m holds the symbols with s / 64 = m, closed by the reference at 64m + 63.
    function bit in_event_window(int sf, int interval);
      foreach (skip_from[i]) begin
        if (sf * SF_LEN + 64 * interval + 63 >= skip_from[i] &&
            sf * SF_LEN + 64 * interval < skip_to[i])
          return 1;
      end
      for (int i = 0; i < event_symbol.size(); i++) begin
        if (sf * SF_LEN + 64 * interval + 63 >= event_first[i] &&
            sf * SF_LEN + 64 * interval < (event_last[i] / 64 + 2) * 64)
          return 1;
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
      if (last_tx >= 0 && r.tx_index > last_tx + 1 && !flag_seen && !cut_pending &&
          !loss_explains_gap())
        fail($sformatf("superframe %0d follows %0d with no truncation flag", r.tx_index, last_tx));
      if (last_tx >= 0 && r.tx_index == last_tx + 1 && flag_seen && !cut_pending)
        fail($sformatf("superframe %0d flags a truncation but none was lost", r.tx_index));
      if (flag_due && !flag_seen)
        fail($sformatf("superframe %0d after a cut by the datapath reset lacks tuser[1]", r.tx_index
             ));
      flag_due = 0;
      last_tx = r.tx_index;
      last_start_at = start_at;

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
            symbol_error[(r.tx_index*2+pol)*PAYLOAD_PER_SF+p] = ERROR_ERASED;
            continue;
          end
          rx[pol] = decide(llr0[pol][p], llr1[pol][p]);
          t[pol] = tx_bits(r.tx_index, pol, p);
          symbol_rx[(r.tx_index*2+pol)*PAYLOAD_PER_SF+p] = rx[pol];
          symbol_error[(r.tx_index*2+pol)*PAYLOAD_PER_SF+p] =
              (quadrant(rx[pol]) - quadrant(t[pol])) & 3;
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

    function int slot(int sf, int pol, int p);
      return (sf * 2 + pol) * PAYLOAD_PER_SF + p;
    endfunction

    // SPANS
    // An event owns every error that starts after the pilot before its first affected
    // symbol and up to the end of its span. A laser step's span runs to two pilot
    // intervals past the symbol from which the estimate stays within 30 MHz of the
    // channel's offset, when that is later than its second pilot.
    function longint span_first_of(int i);
      return longint'(event_first[i] / PILOT_PERIOD) * PILOT_PERIOD - 1;
    endfunction

    function longint span_last_of(int i);
      longint settled_end;
      if (event_settled[i] < 0) return second_pilot_of(i);
      settled_end = (event_settled[i] / PILOT_PERIOD) * PILOT_PERIOD + 3 * PILOT_PERIOD - 1;
      return settled_end > second_pilot_of(i) ? settled_end : second_pilot_of(i);
    endfunction

    function int event_span_of(longint position);
      for (int i = 0; i < event_symbol.size(); i++)
      if (position > span_first_of(i) && position <= span_last_of(i)) return i;
      return -1;
    endfunction

    function void set_settled(int i, longint symbol);
      event_settled[i] = symbol;
    endfunction

    function string event_name(int i);
      return event_detail[i] == "" ? event_kind[i] : {event_kind[i], " ", event_detail[i]};
    endfunction

    function longint second_pilot_of(int i);
      return (event_last[i] / PILOT_PERIOD) * PILOT_PERIOD + 2 * PILOT_PERIOD - 1;
    endfunction

    // WRONG RUNS
    function void report_run(int pol, longint first, longint last, int turns[4]);
      longint length;
      int owner;
      int q;
      length = last - first + 1;
      owner = event_span_of(first);
      q = 1;
      for (int t = 2; t < 4; t++) if (turns[t] > turns[q]) q = t;
      runs++;
      run_first.push_back(first);
      run_last.push_back(last);
      run_pol.push_back(pol);
      run_q.push_back(q);
      run_turned.push_back(turns[q]);
      run_wrong.push_back(turns[1] + turns[2] + turns[3]);
      run_owner.push_back(owner);
      $display("scoreboard: wrong run on %s, %s", run_text(runs - 1),
               owner < 0 ? "outside every span" : $sformatf(
               "in the span of the %s at %0d", event_name(owner), event_symbol[owner]));
      if (length > RUN_LIMIT) begin
        long_runs++;
        fail($sformatf(
             "superframe %0d symbol %0d on %s leaves wrong and unflagged for %0d symbols",
             first / SF_LEN,
             first % SF_LEN,
             pol ? "Y" : "X",
             length
             ));
      end
      if (rotation_free_from >= 0 && last >= rotation_free_from)
        fail($sformatf(
             "superframe %0d symbol %0d on %s wrong and unflagged after symbol %0d",
             last / SF_LEN,
             last % SF_LEN,
             pol ? "Y" : "X",
             rotation_free_from
             ));
    endfunction

    // Marks the wrong symbols of one stretch of unerased symbols that noise does not
    // explain, and reports their runs.
    function void runs_in_segment(int pol, ref longint position[$], ref int index[$],
                                  ref byte unsigned error[$]);
      int n;
      int hits;
      int first;
      int last;
      int turns[4];
      bit covered[];
      n = position.size();
      if (n >= RUN_WINDOW) begin
        covered = new[n];
        hits = 0;
        for (int i = 0; i < n; i++) begin
          hits += int'(error[i] != 0);
          if (i >= RUN_WINDOW) hits -= int'(error[i-RUN_WINDOW] != 0);
          if (i >= RUN_WINDOW - 1 && hits >= RUN_HITS)
            for (int j = i - RUN_WINDOW + 1; j <= i; j++) covered[j] = 1;
        end
        first = -1;
        for (int i = 0; i <= n; i++) begin
          if (i < n && covered[i]) begin
            if (error[i] != 0) begin
              if (first < 0) begin
                first = i;
                turns = '{0, 0, 0, 0};
              end
              last = i;
              turns[error[i]]++;
              symbol_in_run[index[i]] = 1;
            end
          end else if (first >= 0) begin
            report_run(pol, position[first], position[last], turns);
            first = -1;
          end
        end
      end
      position.delete();
      index.delete();
      error.delete();
    endfunction

    // Runs are searched per polarization over the delivered superframes in transmit order.
    // A superframe that was not delivered, or a whole interval's worth of erased payload,
    // ends a run.
    function void find_runs();
      longint position[$];
      int index[$];
      byte unsigned error[$];
      int erased_stretch;
      int k;
      for (int pol = 0; pol < 2; pol++) begin
        erased_stretch = 0;
        for (int sf = 0; sf < tx_superframes; sf++) begin
          if (symbol_error[slot(sf, pol, 0)] == ERROR_ABSENT) begin
            runs_in_segment(pol, position, index, error);
            continue;
          end
          for (int p = 0; p < PAYLOAD_PER_SF; p++) begin
            k = slot(sf, pol, p);
            if (symbol_error[k] == ERROR_ERASED) begin
              erased_stretch++;
              if (erased_stretch == RUN_BREAK) runs_in_segment(pol, position, index, error);
              continue;
            end
            erased_stretch = 0;
            position.push_back(longint'(sf) * SF_LEN + payload_s[p]);
            index.push_back(k);
            error.push_back(symbol_error[k]);
          end
        end
        runs_in_segment(pol, position, index, error);
      end
    endfunction

    // An interval of one polarization is garbled when most of its unerased payload is wrong
    // and most of the wrong symbols lie in no run. This catches wrong data spread too thinly
    // to form a run.
    localparam int GARBLE_LIVE = 16;
    function void find_garbled();
      int live;
      int wrong;
      int in_run;
      int p;
      int k;
      for (int sf = 0; sf < tx_superframes; sf++) begin
        if (symbol_error[slot(sf, 0, 0)] == ERROR_ABSENT) continue;
        for (int m = 0; m < SF_LEN / PILOT_PERIOD; m++) begin
          for (int pol = 0; pol < 2; pol++) begin
            live   = 0;
            wrong  = 0;
            in_run = 0;
            for (int s = m * PILOT_PERIOD; s < (m + 1) * PILOT_PERIOD; s++) begin
              p = payload_p[s];
              if (p < 0) continue;
              k = slot(sf, pol, p);
              if (symbol_error[k] inside {ERROR_ABSENT, ERROR_ERASED}) continue;
              live++;
              if (symbol_error[k] != 0) begin
                wrong++;
                in_run += int'(symbol_in_run[k]);
              end
            end
            if (live >= GARBLE_LIVE && 2 * wrong > live && 2 * in_run < wrong) begin
              garbled_at.push_back(longint'(sf) * SF_LEN + m * PILOT_PERIOD);
              garbled_pol.push_back(pol);
              garbled_wrong.push_back(wrong);
              garbled_live.push_back(live);
            end
          end
        end
      end
    endfunction

    function string garbled_text(int g);
      return $sformatf(
          "%s at superframe %0d symbol %0d, %0d of %0d unerased payload symbols wrong%s",
          garbled_pol[g] ? "Y" : "X",
          garbled_at[g] / SF_LEN,
          garbled_at[g] % SF_LEN,
          garbled_wrong[g],
          garbled_live[g],
          moved_text(garbled_pol[g], garbled_at[g], garbled_at[g] + PILOT_PERIOD - 1)
      );
    endfunction

    // Start of the first interval after a pilot that holds payload.
    function longint interval_after(longint pilot);
      longint interval;
      interval = pilot / PILOT_PERIOD + 1;
      while ((interval * PILOT_PERIOD) % SF_LEN < HDR_LEN) interval++;
      return interval * PILOT_PERIOD;
    endfunction

    // Payload symbols of one polarization in [from, to) that are erased or were not
    // delivered.
    function int lost_on(int pol, longint from, longint to);
      int lost;
      lost = 0;
      for (longint at = from; at < to; at++) lost += int'(lost_at(pol, at));
      return lost;
    endfunction

    // A payload symbol that is erased or was not delivered.
    function bit lost_at(int pol, longint at);
      int sf;
      int p;
      sf = int'(at / SF_LEN);
      p  = payload_p[at%SF_LEN];
      if (p < 0) return 0;
      if (sf >= tx_superframes) return 1;
      return symbol_error[slot(sf, pol, p)] inside {ERROR_ABSENT, ERROR_ERASED};
    endfunction

    function string run_text(int r);
      string kind;
      kind = $sformatf("rotated by %0d", run_q[r]);
      if (2 * run_turned[r] <= run_wrong[r]) kind = "garbled";
      return $sformatf(
          "%s %s from superframe %0d symbol %0d, %0d symbols long, %0d wrong, %0d of them turned by %0d%s",
          run_pol[r] ? "Y" : "X",
          kind,
          run_first[r] / SF_LEN,
          run_first[r] % SF_LEN,
          run_last[r] - run_first[r] + 1,
          run_wrong[r],
          run_turned[r],
          run_q[r],
          moved_text(run_pol[r], run_first[r], run_last[r])
      );
    endfunction

    // Data that left at the wrong position is matched against the symbols sent up to
    // MOVE_REACH positions away, in every turn, over the unerased payload around a run or
    // interval.
    localparam int MOVE_REACH = 8;
    function string moved_text(int pol, longint from, longint to);
      int hits[2*MOVE_REACH+1][4];
      int compared;
      int best_d;
      int best_q;
      int sf;
      int p;
      int k;
      int source_p;
      longint source;
      string side;
      foreach (hits[d, q]) hits[d][q] = 0;
      compared = 0;
      for (longint at = from; at <= to; at++) begin
        if (at < MOVE_REACH) continue;
        sf = int'(at / SF_LEN);
        p  = payload_p[at%SF_LEN];
        if (p < 0 || sf >= tx_superframes) continue;
        k = slot(sf, pol, p);
        if (symbol_error[k] inside {ERROR_ABSENT, ERROR_ERASED}) continue;
        compared++;
        for (int d = -MOVE_REACH; d <= MOVE_REACH; d++) begin
          source = at + d;
          source_p = payload_p[source%SF_LEN];
          if (source_p < 0 || source / SF_LEN >= tx_superframes) continue;
          for (int q = 0; q < 4; q++)
          hits[d+MOVE_REACH][q] += int'(symbol_rx[k] ==
                                        rotate(tx_bits(int'(source / SF_LEN), pol, source_p), q));
        end
      end
      best_d = 0;
      best_q = 0;
      foreach (hits[d, q])
      if (hits[d][q] > hits[best_d+MOVE_REACH][best_q]) begin
        best_d = d - MOVE_REACH;
        best_q = q;
      end
      // a move is named only where it explains most of the symbols, not where random data
      // matches some offset by chance
      if (best_d == 0 || 4 * hits[best_d+MOVE_REACH][best_q] < 3 * compared) return "";
      // a string variable, because a conditional of literals pads the shorter one
      side = "later";
      if (best_d < 0) side = "earlier";
      return $sformatf(", data of the symbols sent %0d positions %s, turned by %0d (%0d of %0d match)",
                       best_d < 0 ? -best_d : best_d, side, best_q, hits[best_d+MOVE_REACH][best_q],
                       compared);
    endfunction

    // Payload symbols lost past the second pilot of the stretch of lost symbols that holds
    // them, over the stretches of either polarization that start in (first, last]. The
    // first payload interval after last counts as well when it was not delivered.
    function int erased_past_own_pilot(longint first, longint last);
      int past;
      longint start;
      longint at;
      longint after;
      bit lost;
      past = 0;
      for (int pol = 0; pol < 2; pol++) begin
        start = -1;
        at = first + 1;
        while (at <= last || (start >= 0 && at <= last + SF_LEN)) begin
          lost = lost_at(pol, at);
          if (payload_p[at%SF_LEN] < 0) begin
            at++;
            continue;
          end
          if (!lost) begin
            start = -1;
            if (at > last) break;
          end else begin
            if (start < 0) begin
              if (at > last) break;
              start = at;
            end
            past += int'(at > (start / PILOT_PERIOD) * PILOT_PERIOD + 2 * PILOT_PERIOD - 1);
          end
          at++;
        end
        after = interval_after(last);
        if (after / SF_LEN >= tx_superframes ||
            symbol_error[slot(int'(after / SF_LEN), pol, 0)] == ERROR_ABSENT)
          past += lost_on(pol, after, after + PILOT_PERIOD);
      end
      return past;
    endfunction

    // Outcome of each injected event, as the test plan defines it for target 2.
    function void classify_events();
      longint first;
      longint last;
      int sf;
      for (int i = 0; i < event_symbol.size(); i++) begin
        sf = int'(event_symbol[i] / SF_LEN);
        event_outcome[i] = 0;
        if (sf >= tx_superframes || symbol_error[slot(sf, 0, 0)] == ERROR_ABSENT) continue;
        first = span_first_of(i);
        last  = span_last_of(i);

        // missed: a wrong run or a garbled interval that starts in the span
        foreach (run_first[r])
        if (run_owner[r] == i && (event_miss_at[i] < 0 || run_first[r] < event_miss_at[i])) begin
          event_miss_at[i] = run_first[r];
          event_miss_pol[i] = run_pol[r];
          event_miss_cause[i] = {"wrong run on ", run_text(r)};
        end
        foreach (garbled_at[g])
        if (garbled_at[g] > first && garbled_at[g] <= last &&
            (event_miss_at[i] < 0 || garbled_at[g] < event_miss_at[i])) begin
          event_miss_at[i] = garbled_at[g];
          event_miss_pol[i] = garbled_pol[g];
          event_miss_cause[i] = {"garbled interval on ", garbled_text(g)};
        end

        // flagged: an erasure that starts in the span goes on past its own second pilot
        event_erased_after[i] = erased_past_own_pilot(first, last);

        if (event_miss_at[i] >= 0) event_outcome[i] = 3;
        else if (event_erased_after[i] != 0) event_outcome[i] = 2;
        else event_outcome[i] = 1;
        if (event_outcome[i] == 3) begin
          $display(
              "MISS %s at symbol %0d (superframe %0d symbol %0d): span to symbol %0d, first wrong symbol at superframe %0d symbol %0d, cause: %s",
              event_name(i), event_symbol[i], event_symbol[i] / SF_LEN, event_symbol[i] % SF_LEN,
              last, event_miss_at[i] / SF_LEN, event_miss_at[i] % SF_LEN, event_miss_cause[i]);
          if (fail_on_miss)
            fail($sformatf("%s at symbol %0d missed", event_name(i), event_symbol[i]));
        end
      end
    endfunction

    // Errors outside every span are the receiver's own. A wrong run there is a missed
    // receiver slip. An erased stretch there is counted as a flagged one, whatever erased
    // it. Slips that the receiver corrected leave nothing in the stream to count.
    function void report_receiver_slips();
      longint start;
      receiver_slips = 0;
      receiver_erasures = 0;
      foreach (run_first[r]) begin
        if (run_owner[r] >= 0) continue;
        receiver_slips++;
        $display("MISS receiver slip at symbol %0d (superframe %0d symbol %0d): %s", run_first[r],
                 run_first[r] / SF_LEN, run_first[r] % SF_LEN, run_text(r));
      end
      foreach (garbled_at[g]) begin
        if (event_span_of(garbled_at[g]) >= 0) continue;
        receiver_slips++;
        $display("MISS receiver slip at symbol %0d (superframe %0d symbol %0d): garbled interval on %s",
                 garbled_at[g], garbled_at[g] / SF_LEN, garbled_at[g] % SF_LEN, garbled_text(g));
      end
      for (int pol = 0; pol < 2; pol++) begin
        start = -1;
        for (int sf = 0; sf < tx_superframes; sf++) begin
          if (symbol_error[slot(sf, pol, 0)] == ERROR_ABSENT) begin
            start = -1;
            continue;
          end
          for (int p = 0; p < PAYLOAD_PER_SF; p++) begin
            if (symbol_error[slot(sf, pol, p)] != ERROR_ERASED) start = -1;
            else if (start < 0) begin
              start = longint'(sf) * SF_LEN + payload_s[p];
              receiver_erasures += int'(event_span_of(start) < 0);
            end
          end
        end
      end
      $display("scoreboard: receiver slips outside every span: %0d missed, %0d erased stretches",
               receiver_slips, receiver_erasures);
    endfunction

    function void report_garbled();
      foreach (garbled_at[g]) $display("scoreboard: garbled interval on %s", garbled_text(g));
      $display("scoreboard: %0d garbled intervals", garbled_at.size());
    endfunction

    function void finish();
      if (finished) return;
      finished = 1;
      find_runs();
      find_garbled();
      classify_events();
      report_receiver_slips();
      report_garbled();
    endfunction

    // Payload symbols of both polarizations in [from, to), and those of them that are
    // erased or were not delivered.
    function void count_erased(longint from, longint to, output int payload, output int lost);
      int sf;
      int p;
      payload = 0;
      lost = 0;
      for (longint at = from; at < to; at++) begin
        sf = int'(at / SF_LEN);
        p  = payload_p[at%SF_LEN];
        if (p < 0) continue;
        for (int pol = 0; pol < 2; pol++) begin
          payload++;
          if (sf >= tx_superframes) lost++;
          else if (symbol_error[slot(sf, pol, p)] inside {ERROR_ABSENT, ERROR_ERASED}) lost++;
        end
      end
    endfunction

    // First interval start at or after a symbol from which RELOCK_SPAN intervals with
    // payload in a row are delivered with at most half of their payload erased on each
    // polarization, or -1.
    localparam int RELOCK_SPAN = 1000;
    function longint relock_symbol(longint from);
      longint intervals;
      int good;
      longint start;
      int sf;
      int p;
      int erased_count[2];
      bit bad;
      good = 0;
      start = -1;
      intervals = longint'(tx_superframes) * (SF_LEN / PILOT_PERIOD);
      for (longint m = from / PILOT_PERIOD; m < intervals; m++) begin
        if ((m * PILOT_PERIOD) % SF_LEN < HDR_LEN) continue;
        sf = int'(m * PILOT_PERIOD / SF_LEN);
        bad = symbol_error[slot(sf, 0, 0)] == ERROR_ABSENT;
        erased_count = '{0, 0};
        for (longint at = m * PILOT_PERIOD; at < (m + 1) * PILOT_PERIOD && !bad; at++) begin
          p = payload_p[at%SF_LEN];
          if (p < 0) continue;
          for (int pol = 0; pol < 2; pol++)
          erased_count[pol] += int'(symbol_error[slot(sf, pol, p)] == ERROR_ERASED);
        end
        bad = bad || 2 * erased_count[0] > PILOT_PERIOD - 1 || 2 * erased_count[1] > PILOT_PERIOD - 1;
        if (bad) begin
          good  = 0;
          start = -1;
        end else begin
          if (good == 0) start = m * PILOT_PERIOD;
          good++;
          if (good == RELOCK_SPAN) return start;
        end
      end
      return -1;
    endfunction

    function real ber();
      return bits == 0 ? 1.0 : real'(errors) / real'(bits);
    endfunction

    // A string variable, because a conditional of literals pads the shorter ones.
    static function string outcome_text(int outcome);
      string text;
      text = "not delivered";
      if (outcome == 1) text = "corrected";
      if (outcome == 2) text = "flagged";
      if (outcome == 3) text = "missed";
      return text;
    endfunction

    // Final figures against the test's limits.
    function void check(int need_superframes, real ber_limit);
      real erased_fraction;
      finish();
      erased_fraction = symbols == 0 ? 1.0 : real'(erased) / real'(symbols);
      $display(
          "scoreboard: %0d superframes, %0d errors in %0d bits (BER %0.3e, limit %0.3e), %0.4f erased (limit %0.4f)",
          superframes, errors, bits, ber(), ber_limit, erased_fraction, erase_limit);
      for (int i = 0; i < event_symbol.size(); i++)
      $display(
          "scoreboard: event %s at symbol %0d: %s, span %0d to %0d, %0d payload symbols erased past their own second pilot",
          event_name(i),
          event_symbol[i],
          outcome_text(event_outcome[i]),
          span_first_of(i) + 1,
          span_last_of(i),
          event_erased_after[i]
      );
      $display("scoreboard: %0d wrong runs, %0d longer than %0d symbols", runs, long_runs,
               RUN_LIMIT);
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
      sb.now = clocks;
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
