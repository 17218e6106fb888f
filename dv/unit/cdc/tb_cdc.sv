// Whole filter against a linear convolution of the stream, with retunes and resets.
module tb_cdc
  import pdsp_pkg::*;
#(
    parameter int LANES  = 16,
    parameter int POINTS = 1024
);

  localparam int S = 2 * LANES;
  localparam int WATCHDOG = 200000;
  localparam int DRAIN = 600;

  logic i_clk = 1'b0;
  logic i_rst_n;
  cdc_cfg_t cfg;
  logic use_scan;
  disp_t scan_disp;
  logic carrier_start;
  logic in_valid;
  sample_t [S-1:0] in_x;
  sample_t [S-1:0] in_y;
  logic out_valid;
  sample_t [S-1:0] out_x;
  sample_t [S-1:0] out_y;
  cdc_status_t status;
  move_t move;

  always #1 i_clk = ~i_clk;

  pdsp_cdc #(
      .LANES (LANES),
      .POINTS(POINTS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_use_scan     (use_scan),
      .i_scan_disp    (scan_disp),
      .i_scan_mask    (scan_disp),
      .i_carrier_start(carrier_start),
      .i_valid        (in_valid),
      .i_x            (in_x),
      .i_y            (in_y),
      .o_valid        (out_valid),
      .o_x            (out_x),
      .o_y            (out_y),
      .o_move         (move),
      .o_status       (status)
  );

  // SCHEDULE
  typedef struct {
    int beat;
    bit reset;
    bit carrier;
    int length;
    int disp;
    bit bypass;
    bit use_scan;
    int scan;
  } event_t;

  event_t events[$];
  string scenario;
  string common;
  int recentre;
  int fd_out;
  int cycle = 0;
  int epoch = -1;
  int epoch_clock = 0;
  int beat = 0;
  int beats = 0;
  int errors = 0;

  task automatic run_python(input string args);
    string cmd;
    int rc;
    cmd = $sformatf("python3 \"$root/dv/unit/cdc/cdc_ref.py\" %s", args);
    rc  = $system(cmd);
    if (rc != 0) $fatal(1, "reference script failed (%0d): %s", rc, cmd);
  endtask

  task automatic read_schedule();
    int fd;
    string line;
    event_t ev;
    string word;
    fd = $fopen("sched.txt", "r");
    if (fd == 0) $fatal(1, "no schedule file");
    while ($fgets(
        line, fd
    ) > 0) begin
      ev = '{default: 0};
      if ($sscanf(line, "beats %d", beats) == 1) continue;
      if ($sscanf(line, "%d reset %d", ev.beat, ev.length) == 2) begin
        ev.reset = 1'b1;
      end else if ($sscanf(line, "%d %s", ev.beat, word) == 2 && word == "carrier") begin
        ev.carrier = 1'b1;
      end else if ($sscanf(
              line, "%d %d %d %d %d", ev.beat, ev.disp, ev.bypass, ev.use_scan, ev.scan
          ) != 5) begin
        $fatal(1, "unparsed schedule line: %s", line);
      end
      events.push_back(ev);
    end
    $fclose(fd);
  endtask

  initial begin
    int fd_in;
    int re;
    int im;
    int reset_left;
    sample_t [1:0][S-1:0] beat_data;
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "filter";
    if (!$value$plusargs("RECENTRE=%d", recentre)) recentre = 0;
    common = $sformatf("--lanes %0d --points %0d --scenario %s --recentre %0d", LANES, POINTS,
                       scenario, recentre);
    run_python($sformatf("gen-filter %s --out stim.txt --sched sched.txt", common));
    read_schedule();
    fd_in  = $fopen("stim.txt", "r");
    fd_out = $fopen("got.txt", "w");
    if (fd_in == 0 || fd_out == 0) $fatal(1, "cannot open stimulus or result file");

    i_rst_n = 1'b0;
    in_valid = 1'b0;
    cfg = '0;
    cfg.recentre = 8'(recentre);
    use_scan = 1'b0;
    scan_disp = '0;
    carrier_start = 1'b0;
    repeat (3) @(posedge i_clk);
    reset_left = 0;

    // One beat per clock, also while the unit is in reset.
    if (beats == 0) $fatal(1, "schedule gives no beat count");
    while (beat < beats) begin
      // Nonblocking writes inside a loop that the simulator does not unroll are lost, so the
      // beat is built with blocking writes and assigned once.
      for (int p = 0; p < 2; p++) begin
        for (int l = 0; l < S; l++) begin
          if ($fscanf(fd_in, "%d %d", re, im) != 2) $fatal(1, "short stimulus at beat %0d", beat);
          beat_data[p][l].re = SAMPLE_W'(re);
          beat_data[p][l].im = SAMPLE_W'(im);
        end
      end
      in_x <= beat_data[0];
      in_y <= beat_data[1];
      carrier_start <= 1'b0;
      foreach (events[i]) begin
        if (events[i].beat == beat) begin
          if (events[i].reset) begin
            reset_left = events[i].length;
          end else if (events[i].carrier) begin
            carrier_start <= 1'b1;
          end else begin
            cfg.disp   <= disp_t'(events[i].disp);
            cfg.bypass <= events[i].bypass;
            use_scan   <= events[i].use_scan;
            scan_disp  <= disp_t'(events[i].scan);
          end
        end
      end
      i_rst_n <= reset_left == 0;
      if (reset_left > 0) reset_left--;
      in_valid <= 1'b1;
      @(posedge i_clk);
      beat++;
    end
    in_valid <= 1'b0;
    $fclose(fd_in);
    repeat (DRAIN) @(posedge i_clk);
    $fclose(fd_out);
    run_python($sformatf("check-filter %s --stim stim.txt --sched sched.txt --got got.txt", common
               ));
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // MONITOR
  // An epoch starts with the first valid beat after a reset, where sample numbering restarts.
  logic rst_seen_r = 1'b1;
  logic rst_held_r = 1'b0;  // reset was also low at the previous edge
  int   beats_seen = 0;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (in_valid) beats_seen <= beats_seen + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG);
    rst_held_r <= !i_rst_n;
    if (!i_rst_n) begin
      rst_seen_r <= 1'b1;
      if (rst_held_r && (out_valid !== 1'b0 || status.swap !== 1'b0)) begin
        $error("output active during reset");
        errors++;
      end
    end else begin
      if (rst_seen_r && in_valid) begin
        rst_seen_r <= 1'b0;
        epoch = epoch + 1;
        epoch_clock = cycle;
        $fwrite(fd_out, "E %0d %0d\n", epoch, beats_seen);
      end
      if (epoch >= 0 && status.swap) begin
        $fwrite(fd_out, "S %0d %0d %0d %0d\n", epoch, cycle - epoch_clock,
                int'(status.active_disp), int'(status.active_carrier));
      end
      if (epoch >= 0 && status.carrier_done) begin
        $fwrite(fd_out, "K %0d %0d %0d\n", epoch, cycle - epoch_clock, int'(status.carrier_bin));
      end
      // Every measurement, tracking ones included, is read inside the unit.
      if (epoch >= 0 && u_dut.measure_done) begin
        $fwrite(fd_out, "M %0d %0d %0d %0d\n", epoch, cycle - epoch_clock,
                int'(u_dut.measured_bin), int'(status.carrier_done));
      end
      if (epoch >= 0 && move.valid) begin
        $fwrite(fd_out, "V %0d %0d %0d %0d %0d\n", epoch, cycle - epoch_clock, int'(move.symbols),
                int'(move.lane), int'(out_valid));
      end
      if (epoch >= 0 && out_valid) begin
        $fwrite(fd_out, "O %0d %0d", epoch, cycle - epoch_clock);
        for (int l = 0; l < S; l++)
        $fwrite(fd_out, " %0d %0d", int'(out_x[l].re), int'(out_x[l].im));
        for (int l = 0; l < S; l++)
        $fwrite(fd_out, " %0d %0d", int'(out_y[l].re), int'(out_y[l].im));
        $fwrite(fd_out, "\n");
      end
    end
  end

endmodule
