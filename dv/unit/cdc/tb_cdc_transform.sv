// Forward and inverse transforms alone against scipy.fft, both fed the same blocks.
module tb_cdc_transform
  import pdsp_cdc_pkg::*;
#(
    parameter int LANES  = 16,
    parameter int POINTS = 1024
);

  localparam int PAR = fft_par(LANES, POINTS);
  localparam int SLOTS = POINTS / PAR;
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int BLOCKS = 12;
  localparam int WATCHDOG = 20000;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic in_valid;
  logic [SLOT_BITS-1:0] in_slot;
  cpx_t [PAR-1:0] in_data;

  always #1 i_clk = ~i_clk;

  // DUTS
  logic [1:0] out_valid;
  logic [1:0][SLOT_BITS-1:0] out_slot;
  cpx_t [1:0][PAR-1:0] out_data;

  pdsp_cdc_fft #(
      .PAR   (PAR),
      .POINTS(POINTS)
  ) u_fft (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid),
      .i_slot (in_slot),
      .i_data (in_data),
      .o_valid(out_valid[0]),
      .o_slot (out_slot[0]),
      .o_data (out_data[0])
  );

  pdsp_cdc_ifft #(
      .PAR   (PAR),
      .POINTS(POINTS)
  ) u_ifft (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid),
      .i_slot (in_slot),
      .i_data (in_data),
      .o_valid(out_valid[1]),
      .o_slot (out_slot[1]),
      .o_data (out_data[1])
  );

  // STIMULUS
  string cmd;
  int fd_in;
  int fd_out[2];
  int errors = 0;
  int out_beats[2] = '{0, 0};
  int expected_slot[2] = '{0, 0};
  int cycle = 0;

  task automatic run_python(input string args);
    int rc;
    cmd = $sformatf("python3 \"$root/dv/unit/cdc/cdc_ref.py\" %s", args);
    rc  = $system(cmd);
    if (rc != 0) $fatal(1, "reference script failed (%0d): %s", rc, cmd);
  endtask

  initial begin
    string common;
    int re;
    int im;
    int gap;
    cpx_t [PAR-1:0] beat_data;
    common = $sformatf("--lanes %0d --points %0d", LANES, POINTS);
    run_python($sformatf("gen-transform %s --blocks %0d --out stim.txt", common, BLOCKS));
    fd_in = $fopen("stim.txt", "r");
    fd_out[0] = $fopen("got_fft.txt", "w");
    fd_out[1] = $fopen("got_ifft.txt", "w");
    if (fd_in == 0 || fd_out[0] == 0 || fd_out[1] == 0)
      $fatal(1, "cannot open stimulus or result file");

    i_rst_n  = 1'b0;
    in_valid = 1'b0;
    in_slot  = '0;
    in_data  = '0;
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;

    for (int b = 0; b < BLOCKS; b++) begin
      // Blocks come back to back or with a few idle clocks between them.
      gap = (b % 3 == 0) ? 0 : b % 4;
      repeat (gap) begin
        in_valid <= 1'b0;
        @(posedge i_clk);
      end
      for (int s = 0; s < SLOTS; s++) begin
        // Nonblocking writes inside a loop that the simulator does not unroll are lost, so the
        // beat is built with blocking writes and assigned once.
        for (int p = 0; p < PAR; p++) begin
          if ($fscanf(fd_in, "%d %d", re, im) != 2) $fatal(1, "short stimulus file");
          beat_data[p].re = FFT_W'(re);
          beat_data[p].im = FFT_W'(im);
        end
        in_data  <= beat_data;
        in_valid <= 1'b1;
        in_slot  <= SLOT_BITS'(s);
        @(posedge i_clk);
      end
    end
    in_valid <= 1'b0;
    repeat (400) @(posedge i_clk);
    for (int d = 0; d < 2; d++) begin
      $fclose(fd_out[d]);
      if (out_beats[d] != BLOCKS * SLOTS) begin
        $error("%0d output beats, expected %0d", out_beats[d], BLOCKS * SLOTS);
        errors++;
      end
    end
    run_python($sformatf("check-transform %s --stim stim.txt --got got_fft.txt", common));
    run_python($sformatf("check-transform %s --inverse 1 --stim stim.txt --got got_ifft.txt", common
               ));
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // MONITOR
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG);
    for (int d = 0; d < 2; d++) begin
      if (i_rst_n && out_valid[d]) begin
        if (int'(out_slot[d]) != expected_slot[d]) begin
          $error("output slot %0d, expected %0d", out_slot[d], expected_slot[d]);
          errors++;
        end
        expected_slot[d] = (expected_slot[d] + 1) % SLOTS;
        $fwrite(fd_out[d], "%0d", cycle);
        for (int p = 0; p < PAR; p++) begin
          $fwrite(fd_out[d], " %0d %0d", int'(out_data[d][p].re), int'(out_data[d][p].im));
        end
        $fwrite(fd_out[d], "\n");
        out_beats[d]++;
      end
    end
  end

endmodule
