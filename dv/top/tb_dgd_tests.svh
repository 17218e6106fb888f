// MONITOR DGD TESTS

  localparam int DGD_READS = 24;
  localparam int DGD_READ_GAP = 40;  // clocks
  localparam real DGD_ALLOWED = 0.15;  // symbols
  localparam real DGD_SAMPLES_PER_SYMBOL = 61.44 / 30.5;

  real dgd_delay;  // symbols, transmit Y late against X

  function automatic bit dgd_owns(string name);
    return name == "mon_dgd";
  endfunction

  // Clean link with the principal states on the outputs: no rotation, noise or linewidth.
  // Y is delayed at its two converters, which on this link differs from a transmit delay
  // only by a constant phase.
  function automatic void set_dgd_scenario();
    int value;
    real skew;
    if (!ENABLE_MON) $fatal(1, "mon_dgd needs the monitor");
    if (!$value$plusargs("y_delay_milli=%d", value)) $fatal(1, "mon_dgd needs +y_delay_milli");
    dgd_delay = real'(value) / 1000.0;
    channel_plusargs();
    if (sc.if_mhz > 1000 || sc.if_mhz < -1000) $fatal(1, "mon_dgd takes a carrier within 1 GHz");
    sc.linewidth_khz = 0;
    sc.cd_ps_nm = 0;
    sc.dgd_ps = 0;
    sc.rot_krad = 0;
    sc.rot_angle_milli = 0;
    skew = -dgd_delay * DGD_SAMPLES_PER_SYMBOL;
    sc.extra = $sformatf("--noiseless --skew 0,0,%0.5f,%0.5f", skew, skew);
  endfunction

  // The figure is the centroid of the filters of output X less that of output Y, and frame's
  // skew of tx X is its header end less that of tx Y. With tx Y late by d symbols the two
  // differ by d, so the figure reads d + skew, with a sign that depends on the tap order only.
  task automatic dgd_run();
    bit [31:0] skew_word;
    bit [31:0] skew_after;
    bit [31:0] numerator;
    bit [31:0] denominator;
    int skew;
    real figure;
    real expected;
    mon.mode = READY_RANDOM;
    wait_superframes(1);
    wait_tracking();
    wait_superframes(sb.superframes + 1);

    apb.read("PDSP_FRAME_SKEW", skew_word);
    figure = 0.0;
    for (int i = 0; i < DGD_READS; i++) begin
      apb.read("PDSP_MON_DGD_NUM", numerator);
      apb.read("PDSP_MON_DGD_DEN", denominator);
      if (denominator == 0) begin
        $error("MON_DGD_DEN reads 0 in tracking");
        return;
      end
      figure += real'(signed'(numerator)) / real'(denominator) / DGD_READS;
      repeat (DGD_READ_GAP) @(negedge clk);
    end
    apb.read("PDSP_FRAME_SKEW", skew_after);
    if (skew_after != skew_word)
      $error("FRAME_SKEW changed from 0x%08x to 0x%08x during the reads", skew_word, skew_after);

    skew = int'(signed'(skew_word[7:0]));
    expected = dgd_delay + skew;
    if (expected < 0.0) expected = -expected;
    $display("dgd: figure %0.3f symbols over %0d reports, Y late by %0.3f, FRAME_SKEW X %0d", figure,
             DGD_READS, dgd_delay, skew);
    if ((figure < 0.0 ? -figure : figure) > expected + DGD_ALLOWED ||
        (figure < 0.0 ? -figure : figure) < expected - DGD_ALLOWED)
      $error("DGD figure %0.3f symbols, expected magnitude %0.3f within %0.2f (Y late by %0.3f, FRAME_SKEW X %0d)",
             figure, expected, DGD_ALLOWED, dgd_delay, skew);
  endtask
