// Carrier bin measurement against the rule and the carrier of the channel.
module tb_cdc_carrier
  import pdsp_pkg::*;
#(
    parameter int LANES  = 16,
    parameter int POINTS = 1024
);

  localparam int S = 2 * LANES;
  localparam int IDLE_PERIOD = 37;  // an idle clock comes before every beat b with b % 37 == 5
  localparam int RESET_CLOCKS = 3;
  localparam int DRAIN = 64;
  localparam int WATCHDOG = 400000;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic start;
  logic in_valid;
  sample_t [S-1:0] in_x;
  sample_t [S-1:0] in_y;
  logic done;
  carrier_t bin;

  always #1 i_clk = ~i_clk;

  pdsp_cdc_carrier #(
      .LANES (LANES),
      .POINTS(POINTS)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start),
      .i_valid(in_valid),
      .i_x    (in_x),
      .i_y    (in_y),
      .o_done (done),
      .o_bin  (bin)
  );

  // SCHEDULE
  int start_at  [int];
  int reset_at  [int];
  int beats = 0;
  int cycle = 0;
  int fd_out;

  task automatic run_python(input string args);
    string cmd;
    int rc;
    cmd = $sformatf("python3 \"$root/dv/unit/cdc/cdc_carrier_ref.py\" %s", args);
    rc  = $system(cmd);
    if (rc != 0) $fatal(1, "reference script failed (%0d): %s", rc, cmd);
  endtask

  task automatic read_schedule();
    int fd;
    int at;
    string line;
    string word;
    fd = $fopen("sched.txt", "r");
    if (fd == 0) $fatal(1, "no schedule file");
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "beats %d", beats) == 1) continue;
      if ($sscanf(line, "%d %s", at, word) != 2) $fatal(1, "unparsed schedule line: %s", line);
      if (word == "start") start_at[at] = 1;
      else if (word == "reset") reset_at[at] = 1;
      else $fatal(1, "unknown schedule event: %s", line);
    end
    $fclose(fd);
  endtask

  initial begin
    string common;
    int fd_in;
    int re;
    int im;
    sample_t [1:0][S-1:0] beat_data;
    common = $sformatf("--lanes %0d --points %0d", LANES, POINTS);
    run_python($sformatf("gen %s --out stim.txt --sched sched.txt", common));
    read_schedule();
    if (beats == 0) $fatal(1, "schedule gives no beat count");
    fd_in  = $fopen("stim.txt", "r");
    fd_out = $fopen("got.txt", "w");
    if (fd_in == 0 || fd_out == 0) $fatal(1, "cannot open stimulus or result file");

    i_rst_n  = 1'b0;
    start    = 1'b0;
    in_valid = 1'b0;
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;

    for (int b = 0; b < beats; b++) begin
      for (int p = 0; p < 2; p++) begin
        for (int l = 0; l < S; l++) begin
          if ($fscanf(fd_in, "%d %d", re, im) != 2) $fatal(1, "short stimulus at beat %0d", b);
          beat_data[p][l].re = SAMPLE_W'(re);
          beat_data[p][l].im = SAMPLE_W'(im);
        end
      end

      // Reset and idle clocks come before the beat
      if (reset_at.exists(b)) begin
        i_rst_n  <= 1'b0;
        in_valid <= 1'b0;
        start    <= 1'b0;
        repeat (RESET_CLOCKS) @(posedge i_clk);
        i_rst_n <= 1'b1;
        $fwrite(fd_out, "R %0d\n", b);
      end
      if (b % IDLE_PERIOD == 5) begin
        in_valid <= 1'b0;
        start    <= 1'b0;
        @(posedge i_clk);
      end

      in_x <= beat_data[0];
      in_y <= beat_data[1];
      in_valid <= 1'b1;
      start <= start_at.exists(b);
      $fwrite(fd_out, "V %0d %0d\n", b, cycle);
      @(posedge i_clk);
    end
    in_valid <= 1'b0;
    start <= 1'b0;
    $fclose(fd_in);
    repeat (DRAIN) @(posedge i_clk);
    $fclose(fd_out);
    run_python($sformatf("check %s --stim stim.txt --sched sched.txt --got got.txt", common));
    $display("TEST PASSED");
    $finish;
  end

  // MONITOR
  // cycle counts edges, so a beat written with cycle c is sampled at the edge that ends clock c.
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG);
    if (i_rst_n && done) $fwrite(fd_out, "D %0d %0d\n", cycle, int'(bin));
  end

endmodule
