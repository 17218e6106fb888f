// Unit testbench of pdsp_ingress against a floating-point model of the front end.
module tb_ingress;
  import pdsp_pkg::*;

  parameter int LANES = 16;

  localparam int N = 2 * LANES;
  localparam real FS = 61.44e9;
  localparam real BAUD = 30.5e9;
  localparam real BETA = 0.2;
  localparam real PI = 3.14159265358979;
  localparam int LATENCY = 9;
  localparam int SPAN = 16;
  localparam int PULSE_STEPS = 256;
  localparam int HISTORY = 32;  // model samples kept before the current word
  localparam int MEAS_LOG = $clog2(N + 1) - 1 < 4 ? $clog2(N + 1) - 1 : 4;
  localparam int MEAS = 1 << MEAS_LOG;
  localparam int DC_MEAS = 1 << ($clog2(N + 1) - 1);  // DC mean over 2^floor(log2 N)
  localparam int WATCHDOG = 100000;
  // Register limits of the loops, in the model's units
  localparam real DC_MAX = 128.0 - 1.0 / 65536.0;
  localparam real GAIN_MAX = 16.0 - 1.0 / 1048576.0;
  localparam real RHO_MAX = 1.0 - 1.0 / 8388608.0;

  function automatic real fabs(real v);
    return v < 0.0 ? -v : v;
  endfunction

  function automatic real sinc(real u);
    if (u == 0.0) return 1.0;
    return $sin(PI * u) / (PI * u);
  endfunction

  // CLEAN SIGNAL
  // Raised-cosine QPSK in both polarizations, one complex value per polarization.
  class source;
    real pulse[];
    real sym_re[2][];
    real sym_im[2][];
    int symbols;

    function new(int symbol_count);
      symbols = symbol_count + 4 * SPAN;
      pulse   = new[2 * SPAN * PULSE_STEPS + 2];
      for (int i = 0; i < pulse.size(); i++) begin
        real u;
        real den;
        u   = real'(i) / PULSE_STEPS - SPAN;
        den = 1.0 - (2.0 * BETA * u) ** 2;
        if (fabs(den) < 1e-9) pulse[i] = PI / 4.0 * sinc(1.0 / (2.0 * BETA));
        else pulse[i] = sinc(u) * $cos(PI * BETA * u) / den;
      end
      for (int p = 0; p < 2; p++) begin
        sym_re[p] = new[symbols];
        sym_im[p] = new[symbols];
        for (int k = 0; k < symbols; k++) begin
          sym_re[p][k] = $urandom_range(1) ? 1.0 : -1.0;
          sym_im[p][k] = $urandom_range(1) ? 1.0 : -1.0;
        end
      end
    endfunction

    function real pulse_at(real u);
      real position;
      int  index;
      real frac;
      position = (u + SPAN) * PULSE_STEPS;
      if (position < 0.0 || position >= 2 * SPAN * PULSE_STEPS) return 0.0;
      index = int'($floor(position));
      frac  = position - index;
      return pulse[index] * (1.0 - frac) + pulse[index+1] * frac;
    endfunction

    // Component c (0 I, 1 Q) of polarization p at sample time n
    function real value(int p, int c, real n);
      real u;
      int  k0;
      real sum;
      u   = n / FS * BAUD + 2 * SPAN;
      k0  = int'($floor(u));
      sum = 0.0;
      for (int k = k0 - SPAN + 1; k <= k0 + SPAN; k++) begin
        if (k < 0 || k >= symbols) continue;
        sum += pulse_at(u - k) * (c == 0 ? sym_re[p][k] : sym_im[p][k]);
      end
      return sum;
    endfunction
  endclass

  // FLOATING-POINT FRONT END
  class model;
    real coef[16][9];
    real dc[4];
    real gain[4];
    real rho[2];
    real d_hist[4][$];  // DC-free samples, oldest first
    real out[4][];
    real clock_power[4];

    function new();
      for (int f = 0; f < 16; f++) begin
        real sum;
        sum = 0.0;
        for (int i = 0; i < 9; i++) begin
          real u;
          u = i - 4 - f / 16.0;
          coef[f][i] = sinc(u) * (0.5 + 0.5 * $cos(2.0 * PI * u / 10.0));
          sum += coef[f][i];
        end
        for (int i = 0; i < 9; i++) coef[f][i] /= sum;
      end
      for (int l = 0; l < 4; l++) out[l] = new[N];
      reset();
    endfunction

    function void reset();
      for (int l = 0; l < 4; l++) begin
        dc[l]   = 0.0;
        gain[l] = 1.0;
        d_hist[l].delete();
        for (int i = 0; i < HISTORY; i++) d_hist[l].push_back(0.0);
      end
      rho[0] = 0.0;
      rho[1] = 0.0;
    endfunction

    function void step(int adc[4][], ingress_cfg_t cfg);
      real k[4][];
      real mean_d[4];
      for (int l = 0; l < 4; l++) begin
        int s;
        int a;
        int f;
        k[l] = new[N];
        mean_d[l] = 0.0;
        clock_power[l] = 0.0;
        for (int i = 0; i < N; i++) begin
          real d;
          d = adc[l][i] - dc[l];
          d_hist[l].push_back(d);
          if (i < DC_MEAS) mean_d[l] += d / DC_MEAS;
          if (i < MEAS) clock_power[l] += d * d / MEAS;
        end
        s = $signed(cfg.skew[l]);
        if (s > 128) s = 128;
        if (s < -128) s = -128;
        a = s >>> 4;
        f = s & 15;
        for (int i = 0; i < N; i++) begin
          k[l][i] = 0.0;
          for (int t = 0; t < 9; t++) k[l][i] += coef[f][t] * d_hist[l][HISTORY+i-8-a-t];
        end
        while (d_hist[l].size() > HISTORY) void'(d_hist[l].pop_front());
      end
      for (int p = 0; p < 2; p++) begin
        real corr;
        corr = 0.0;
        for (int i = 0; i < N; i++) begin
          real q;
          q = k[2*p+1][i] - rho[p] * k[2*p][i];
          out[2*p][i] = k[2*p][i] * gain[2*p];
          out[2*p+1][i] = q * gain[2*p+1];
          if (i < MEAS) corr += out[2*p][i] * out[2*p+1][i] / MEAS;
        end
        if (!cfg.freeze) rho[p] += corr / 16384.0 / (2.0 ** cfg.iq_shift);
        if (rho[p] > RHO_MAX) rho[p] = RHO_MAX;
        if (rho[p] < -1.0) rho[p] = -1.0;
      end
      for (int l = 0; l < 4; l++) begin
        real power;
        power = 0.0;
        for (int i = 0; i < MEAS; i++) power += out[l][i] ** 2 / MEAS;
        if (!cfg.freeze) begin
          dc[l] += mean_d[l] / (2.0 ** cfg.dc_shift);
          if (dc[l] > DC_MAX) dc[l] = DC_MAX;
          if (dc[l] < -128.0) dc[l] = -128.0;
          gain[l] += (real'(cfg.gain_target) - power) / 4096.0 / (2.0 ** cfg.gain_shift);
          if (gain[l] < 0.0) gain[l] = 0.0;
          if (gain[l] > GAIN_MAX) gain[l] = GAIN_MAX;
        end
      end
    endfunction
  endclass

  // SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  ingress_cfg_t cfg;
  logic [N-1:0][ADC_W-1:0] adc_xi;
  logic [N-1:0][ADC_W-1:0] adc_xq;
  logic [N-1:0][ADC_W-1:0] adc_yi;
  logic [N-1:0][ADC_W-1:0] adc_yq;
  logic out_valid;
  sample_t [N-1:0] out_x;
  sample_t [N-1:0] out_y;
  ingress_status_t status;

  always #1 clk = ~clk;

  pdsp_ingress #(
      .LANES(LANES)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_cfg   (cfg),
      .i_adc_xi(adc_xi),
      .i_adc_xq(adc_xq),
      .i_adc_yi(adc_yi),
      .i_adc_yq(adc_yq),
      .o_valid (out_valid),
      .o_x     (out_x),
      .o_y     (out_y),
      .o_status(status)
  );

  // CHANNEL SETTINGS
  source src;
  model ref_model;
  real lane_delay[4];  // samples, the lane carries the signal this much late
  real lane_dc[4];
  real lane_scale[4];
  real iq_phase[2];  // radians, Q picks up sin(phase) of I
  real amplitude;
  real sigma;

  // Reference words on their way to the output, 4*N values per word, lane by lane
  real expected_q[$];
  real clean_q[$];
  int words_queued;

  int errors;
  int cycle;
  longint sample_index;
  real err_power;
  real ref_power;
  real clean_err[4];
  real clean_ref[4];
  real clean_cross[4];
  real clean_self[4];
  bit measure;
  int valid_low_after_reset;

  function real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom_range(1 << 30)) + 1.0) / real'((1 << 30) + 2);
    u2 = real'($urandom_range(1 << 30)) / real'(1 << 30);
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function int quantize(real v);
    int q;
    q = $rtoi(v >= 0.0 ? v + 0.5 : v - 0.5);
    if (q > 127) q = 127;
    if (q < -128) q = -128;
    return q;
  endfunction

  // One clock: check the output of the last edge, then drive the next word
  task automatic clock_cycle();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
    if (rst_n && out_valid) begin
      if (words_queued < LATENCY) begin
        $error("cycle %0d: o_valid before the pipeline filled", cycle);
        errors++;
      end else begin
        real expected[4][];
        real clean[4][];
        for (int l = 0; l < 4; l++) begin
          expected[l] = new[N];
          clean[l] = new[N];
          for (int i = 0; i < N; i++) begin
            expected[l][i] = expected_q.pop_front();
            clean[l][i] = clean_q.pop_front();
          end
        end
        words_queued--;
        if (measure) compare(expected, clean);
      end
    end
    drive_next();
  endtask

  // Drive the converter word for the next edge and queue its reference
  function void drive_next();
    int adc[4][];
    for (int l = 0; l < 4; l++) adc[l] = new[N];
    for (int i = 0; i < N; i++) begin
      real n;
      real v [4];
      n = real'(sample_index + i);
      for (int p = 0; p < 2; p++) begin
        real i_lane;
        real q_lane;
        i_lane = src.value(p, 0, n - lane_delay[2*p]);
        q_lane = src.value(p, 1, n - lane_delay[2*p+1]) * $cos(iq_phase[p]) +
            src.value(p, 0, n - lane_delay[2*p+1]) * $sin(iq_phase[p]);
        v[2*p] = i_lane;
        v[2*p+1] = q_lane;
      end
      for (int l = 0; l < 4; l++) begin
        adc[l][i] = quantize(amplitude * lane_scale[l] * v[l] + lane_dc[l] + sigma * gauss());
      end
      adc_xi[i] = ADC_W'(adc[0][i]);
      adc_xq[i] = ADC_W'(adc[1][i]);
      adc_yi[i] = ADC_W'(adc[2][i]);
      adc_yq[i] = ADC_W'(adc[3][i]);
    end
    if (rst_n) begin
      ref_model.step(adc, cfg);
      for (int l = 0; l < 4; l++) begin
        for (int i = 0; i < N; i++) begin
          expected_q.push_back(ref_model.out[l][i]);
          // the chain delays every lane by 12 samples once skew is undone
          clean_q.push_back(src.value(l / 2, l % 2, real'(sample_index + i) - 12.0));
        end
      end
      words_queued++;
    end
    sample_index += N;
  endfunction

  function void compare(real expected[4][], real clean[4][]);
    for (int i = 0; i < N; i++) begin
      real got[4];
      got[0] = $signed(out_x[i].re);
      got[1] = $signed(out_x[i].im);
      got[2] = $signed(out_y[i].re);
      got[3] = $signed(out_y[i].im);
      for (int l = 0; l < 4; l++) begin
        err_power += (got[l] - expected[l][i]) ** 2;
        ref_power += expected[l][i] ** 2;
        clean_cross[l] += got[l] * clean[l][i];
        clean_self[l] += clean[l][i] ** 2;
        clean_ref[l] += got[l] ** 2;
      end
    end
  endfunction

  function void clear_measure();
    err_power = 0.0;
    ref_power = 0.0;
    for (int l = 0; l < 4; l++) begin
      clean_cross[l] = 0.0;
      clean_self[l]  = 0.0;
      clean_ref[l]   = 0.0;
    end
  endfunction

  task automatic apply_reset(int length);
    rst_n = 1'b0;
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      cycle++;
      if (out_valid) begin
        $error("cycle %0d: o_valid high in reset", cycle);
        errors++;
      end
    end
    expected_q.delete();
    clean_q.delete();
    words_queued = 0;
    ref_model.reset();
    rst_n = 1'b1;
    drive_next();
  endtask

  // Runs clocks and reports the model and clean-signal errors over the second half
  task automatic run_and_check(string name, int clocks, real model_bound, real clean_bound,
                               bit check_clean = 1'b1);
    real evm;
    measure = 0;
    clear_measure();
    for (int c = 0; c < clocks; c++) begin
      if (c == clocks / 2) measure = 1;
      clock_cycle();
    end
    measure = 0;
    evm = 10.0 * $log10(err_power / ref_power);
    $display("%s: RTL against float model %.1f dB (bound %.1f)", name, evm, model_bound);
    if (!(evm < model_bound)) begin
      $error("%s: model error %.1f dB above %.1f dB", name, evm, model_bound);
      errors++;
    end
    for (int l = 0; l < 4; l++) begin
      real scale;
      real residual;
      real clean_evm;
      // least-squares scale of the clean component, the rest is error
      scale = clean_cross[l] / clean_self[l];
      residual = clean_ref[l] - scale * clean_cross[l];
      clean_evm = 10.0 * $log10(residual / (scale * clean_cross[l]));
      $display("%s: lane %0d against the clean signal %.1f dB, rms %.1f (bound %.1f dB)", name, l,
               clean_evm, $sqrt(clean_ref[l] * 2.0 / (clocks * N)), clean_bound);
      if (check_clean && !(clean_evm < clean_bound)) begin
        $error("%s: lane %0d clean error %.1f dB above %.1f dB", name, l, clean_evm, clean_bound);
        errors++;
      end
    end
  endtask

  // Fast loop steps first, then the measured ones
  task automatic settle();
    cfg.dc_shift   = 4'd6;
    cfg.gain_shift = 4'd6;
    cfg.iq_shift   = 4'd6;
    for (int c = 0; c < 400; c++) clock_cycle();
    cfg.dc_shift   = 4'd9;
    cfg.gain_shift = 4'd9;
    cfg.iq_shift   = 4'd9;
  endtask

  // LOS across the hysteresis: each level holds for several windows
  task automatic check_los(real level, bit expected, string what);
    amplitude = level;
    for (int c = 0; c < 6 * (1 << cfg.los_window); c++) clock_cycle();
    $display("LOS %s: amplitude %.1f, power %0d %0d %0d %0d, los %0b", what, level,
             status.power[0], status.power[1], status.power[2], status.power[3], status.los);
    if (status.los !== expected) begin
      $error("LOS %s: los %0b, expected %0b", what, status.los, expected);
      errors++;
    end
  endtask

  task automatic check_power();
    // Window power against the model's DC-free power of the same lanes
    real model_power[4];
    int  windows;
    for (int l = 0; l < 4; l++) model_power[l] = 0.0;
    windows = 8;
    for (int c = 0; c < windows * (1 << cfg.los_window); c++) begin
      clock_cycle();
      for (int l = 0; l < 4; l++) model_power[l] += ref_model.clock_power[l];
    end
    for (int l = 0; l < 4; l++) begin
      real expected;
      expected = model_power[l] / (windows * (1 << cfg.los_window));
      $display("power lane %0d: status %0d, model %.1f", l, status.power[l], expected);
      if (fabs(status.power[l] - expected) > 0.1 * expected + 4.0) begin
        $error("lane %0d power %0d, model %.1f", l, status.power[l], expected);
        errors++;
      end
    end
  endtask

  // LIMITS
  // A skew past the register range is clamped to 8 samples, and loop steps at shift 0
  // drive the DC, gain and correlation registers into their limits. The slow loops must
  // then bring the lanes back to the model.
  task automatic check_limits(int clocks, bit loops);
    cfg.skew[0] = 9'sd200;
    cfg.skew[1] = -9'sd200;
    settle();
    run_and_check("skew past the range", clocks / 2, -30.0, -25.0, 1'b0);
    if (!loops) return;

    amplitude = 0.0;
    sigma = 0.0;
    lane_dc = '{0.0, 0.0, 0.0, 0.0};
    cfg.dc_shift = 4'd0;
    cfg.gain_shift = 4'd0;
    cfg.iq_shift = 4'd0;
    for (int c = 0; c < 40; c++) clock_cycle();
    amplitude = 120.0;
    lane_dc = '{120.0, -120.0, 120.0, -120.0};
    for (int c = 0; c < 200; c++) clock_cycle();

    amplitude = 30.0;
    sigma = 0.5;
    lane_dc = '{10.0, -7.0, 4.0, -12.0};
    for (int l = 0; l < 4; l++) cfg.skew[l] = 9'($rtoi(-16.0 * lane_delay[l]));
    settle();
    run_and_check("after the limits", clocks, -30.0, -25.0);
  endtask

  initial begin
    int clocks;
    bit frozen_clean;
    if (!$value$plusargs("clocks=%d", clocks)) clocks = 3000;
    frozen_clean = $test$plusargs("frozen_clean");
    src = new((6 * clocks + 6000) * N / 2);
    ref_model = new();
    errors = 0;
    cycle = 0;
    sample_index = 0;
    measure = 0;

    lane_delay = '{-7.5625, 8.0, 3.3125, -8.0};
    lane_dc = '{10.0, -7.0, 4.0, -12.0};
    lane_scale = '{1.0, 0.8, 1.1, 1.2};
    iq_phase = '{10.0 * PI / 180.0, -6.0 * PI / 180.0};
    amplitude = 30.0;
    sigma = 0.5;

    cfg = '0;
    cfg.dc_shift = 4'd9;
    cfg.gain_target = 16'd16384;
    cfg.gain_shift = 4'd9;
    cfg.iq_shift = 4'd9;
    for (int l = 0; l < 4; l++) cfg.skew[l] = 9'($rtoi(-16.0 * lane_delay[l]));
    cfg.los_on = 16'd40;
    cfg.los_off = 16'd160;
    cfg.los_window = 4'd6;
    cfg.freeze = 1'b0;
    $display("LANES %0d, clocks %0d, skew %0d %0d %0d %0d", LANES, clocks, $signed(cfg.skew[0]),
             $signed(cfg.skew[1]), $signed(cfg.skew[2]), $signed(cfg.skew[3]));

    apply_reset(4);
    valid_low_after_reset = 0;
    for (int c = 0; c < LATENCY; c++) begin
      if (c < LATENCY - 1 && out_valid) begin
        $error("o_valid high %0d clocks after reset", c);
        errors++;
      end
      clock_cycle();
    end
    if (!status.los) begin
      $error("los clear before the first window");
      errors++;
    end

    // skew, IQ imbalance and DC offset
    settle();
    run_and_check("impaired", clocks, -30.0, -25.0);
    check_power();

    // freeze holds the loops, so halving the input halves the output
    cfg.freeze = 1'b1;
    amplitude  = 15.0;
    // The DC estimate is frozen with its noise, which against the halved signal comes
    // within a dB of the clean bound, so that bound is its own test.
    run_and_check("frozen", 400, -30.0, -25.0, frozen_clean);
    if (clean_ref[0] / (200.0 * N) > 16384.0 / 2.0) begin
      $error("output power %.0f did not drop under freeze", clean_ref[0] / (200.0 * N));
      errors++;
    end
    cfg.freeze = 1'b0;
    amplitude  = 30.0;
    run_and_check("released", clocks / 2, -30.0, -25.0);

    // LOS on and off across the hysteresis
    check_los(30.0, 1'b0, "signal");
    check_los(9.0, 1'b0, "between thresholds from above");
    check_los(1.0, 1'b1, "below los_on");
    check_los(9.0, 1'b1, "between thresholds from below");
    check_los(30.0, 1'b0, "above los_off");

    // a shorter window committed while the count is past its end
    cfg.los_window = 4'd10;
    for (int c = 0; c < 300; c++) clock_cycle();
    cfg.los_window = 4'd4;
    check_los(1.0, 1'b1, "after the window shrank");
    cfg.los_window = 4'd6;
    check_los(30.0, 1'b0, "after the window grew back");

    // reset in mid-traffic, then recover
    apply_reset(3);
    for (int c = 0; c < LATENCY; c++) begin
      if (c < LATENCY - 1 && out_valid) begin
        $error("o_valid high %0d clocks after reset", c);
        errors++;
      end
      clock_cycle();
    end
    if (!out_valid || !status.los) begin
      $error("after reset: o_valid %0b los %0b", out_valid, status.los);
      errors++;
    end
    settle();
    run_and_check("after reset", clocks, -30.0, -25.0);
    if ($test$plusargs("limits")) check_limits(clocks, 1'b1);
    else if ($test$plusargs("skew_limit")) check_limits(clocks, 1'b0);

    if (errors != 0) begin
      $display("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
