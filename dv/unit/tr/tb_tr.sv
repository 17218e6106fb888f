// Unit testbench of pdsp_tr against a floating-point channel and NCO model.
module tb_tr;
  import pdsp_pkg::*;

  parameter int LANES = 16;

  localparam int N = 2 * LANES;
  localparam real FS = 61.44e9;
  localparam real BAUD = 30.5e9;
  localparam real PI = 3.14159265358979;
  localparam real LAMBDA2_C = 8.0137e-21;  // (1550 nm)^2 / c, s·m
  localparam real AMPLITUDE = 120.0;
  localparam longint T_NOM = 64'd4325947388;
  localparam real TWO32 = 4294967296.0;
  localparam int LATENCY = 9;
  localparam int SPAN = 16;  // pulse half-length in symbols
  localparam int PULSE_STEPS = 256;  // table points per symbol
  localparam int WATCHDOG = 400000;

  function automatic real fabs(real v);
    return v < 0.0 ? -v : v;
  endfunction

  // CHANNEL
  class channel;
    real ppm;
    real delay;  // seconds, added to every symbol time
    real dgd;  // seconds, principal states at 45 degrees
    real carrier;  // carrier offset in Hz
    real sigma;  // noise per component, in LSB
    real pulse[];
    real pulse_im[];  // imaginary part of the pulse once dispersion is added
    real sym_re[2][];
    real sym_im[2][];
    int symbols;

    function new(int symbol_count);
      symbols = symbol_count + 4 * SPAN;
      make_pulse(0.2, 0.0);
      for (int p = 0; p < 2; p++) begin
        sym_re[p] = new[symbols];
        sym_im[p] = new[symbols];
        for (int k = 0; k < symbols; k++) begin
          sym_re[p][k] = $urandom_range(1) ? 1.0 : -1.0;
          sym_im[p][k] = $urandom_range(1) ? 1.0 : -1.0;
        end
      end
      ppm     = 0.0;
      delay   = 0.0;
      dgd     = 0.0;
      carrier = 0.0;
      sigma   = 0.0;
    endfunction

    // Raised-cosine pulse of roll-off beta with the given dispersion in ps/nm, or with
    // root the root-raised-cosine pulse of the transmitter as the receiver sees it
    function void make_pulse(real beta, real cd, bit root = 0);
      pulse = new[2 * SPAN * PULSE_STEPS + 2];
      pulse_im = new[2 * SPAN * PULSE_STEPS + 2];
      for (int i = 0; i < pulse.size(); i++) begin
        real u;
        real den;
        u = real'(i) / PULSE_STEPS - SPAN;
        den = 1.0 - (2.0 * beta * u) ** 2;
        pulse_im[i] = 0.0;
        if (u == 0.0) pulse[i] = 1.0;
        else if (fabs(den) < 1e-9) pulse[i] = PI / 4.0 * sinc(1.0 / (2.0 * beta));
        else pulse[i] = sinc(u) * $cos(PI * beta * u) / den;
      end
      if (cd != 0.0 || root) begin
        // spectrum integral in symbol-rate units, phase pi·D·lambda^2/c·f^2
        int steps;
        real band_edge;
        real k;
        real spectrum[];
        real phase[];
        steps = 512;
        band_edge = (1.0 + beta) / 2.0;
        k = PI * cd * 1e-3 * LAMBDA2_C * BAUD * BAUD;
        spectrum = new[steps];
        phase = new[steps];
        for (int s = 0; s < steps; s++) begin
          real f;
          real a;
          f = -band_edge + (real'(s) + 0.5) * 2.0 * band_edge / steps;
          a = fabs(f);
          if (a <= (1.0 - beta) / 2.0) spectrum[s] = 1.0;
          else spectrum[s] = 0.5 * (1.0 + $cos(PI / beta * (a - (1.0 - beta) / 2.0)));
          if (root) spectrum[s] = $sqrt(spectrum[s]);
          spectrum[s] = spectrum[s] * 2.0 * band_edge / steps;
          phase[s] = k * f * f;
        end
        for (int i = 0; i < pulse.size(); i++) begin
          real u;
          real re;
          real im;
          u  = real'(i) / PULSE_STEPS - SPAN;
          re = 0.0;
          im = 0.0;
          for (int s = 0; s < steps; s++) begin
            real f;
            real angle;
            f = -band_edge + (real'(s) + 0.5) * 2.0 * band_edge / steps;
            angle = phase[s] + 2.0 * PI * f * u;
            re += spectrum[s] * $cos(angle);
            im += spectrum[s] * $sin(angle);
          end
          pulse[i] = re;
          pulse_im[i] = im;
        end
      end
    endfunction

    static function real sinc(real u);
      if (u == 0.0) return 1.0;
      return $sin(PI * u) / (PI * u);
    endfunction

    function void pulse_at(real u, output real re, output real im);
      real position;
      int  index;
      real frac;
      position = (u + SPAN) * PULSE_STEPS;
      re = 0.0;
      im = 0.0;
      if (position < 0.0 || position >= 2 * SPAN * PULSE_STEPS) return;
      index = int'($floor(position));
      frac = position - index;
      re = pulse[index] * (1.0 - frac) + pulse[index+1] * frac;
      im = pulse_im[index] * (1.0 - frac) + pulse_im[index+1] * frac;
    endfunction

    // Transmitted polarization p at time t, noise free
    function void transmit(int p, real t, output real re, output real im);
      real u;
      int  k0;
      u  = (t - delay) * BAUD * (1.0 + ppm * 1e-6) + 2 * SPAN;
      k0 = int'($floor(u));
      re = 0.0;
      im = 0.0;
      for (int k = k0 - SPAN + 1; k <= k0 + SPAN; k++) begin
        real h_re;
        real h_im;
        if (k < 0 || k >= symbols) continue;
        pulse_at(u - k, h_re, h_im);
        re += h_re * sym_re[p][k] - h_im * sym_im[p][k];
        im += h_re * sym_im[p][k] + h_im * sym_re[p][k];
      end
    endfunction

    function void receive(real t, output real x_re, output real x_im, output real y_re,
                          output real y_im);
      if (dgd == 0.0) begin
        transmit(0, t, x_re, x_im);
        transmit(1, t, y_re, y_im);
      end else begin
        real c;
        real ax_re, ax_im, ay_re, ay_im, bx_re, bx_im, by_re, by_im;
        real p1_re, p1_im, p2_re, p2_im;
        c = $sqrt(0.5);
        transmit(0, t - dgd / 2, ax_re, ax_im);
        transmit(1, t - dgd / 2, ay_re, ay_im);
        transmit(0, t + dgd / 2, bx_re, bx_im);
        transmit(1, t + dgd / 2, by_re, by_im);
        p1_re = c * (ax_re + ay_re);
        p1_im = c * (ax_im + ay_im);
        p2_re = c * (by_re - bx_re);
        p2_im = c * (by_im - bx_im);
        x_re  = c * (p1_re - p2_re);
        x_im  = c * (p1_im - p2_im);
        y_re  = c * (p1_re + p2_re);
        y_im  = c * (p1_im + p2_im);
      end
      if (carrier != 0.0) begin
        real c;
        real s;
        real re;
        c = $cos(2.0 * PI * carrier * t);
        s = $sin(2.0 * PI * carrier * t);
        re = x_re * c - x_im * s;
        x_im = x_re * s + x_im * c;
        x_re = re;
        re = y_re * c - y_im * s;
        y_im = y_re * s + y_im * c;
        y_re = re;
      end
      x_re *= AMPLITUDE;
      x_im *= AMPLITUDE;
      y_re *= AMPLITUDE;
      y_im *= AMPLITUDE;
    endfunction

    function real gauss();
      real u1;
      real u2;
      u1 = (real'($urandom_range(1 << 30)) + 1.0) / real'((1 << 30) + 2);
      u2 = real'($urandom_range(1 << 30)) / real'(1 << 30);
      return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
    endfunction

    function logic signed [SAMPLE_W-1:0] quantize(real v);
      real r;
      r = v + sigma * gauss();
      if (r > 511.0) r = 511.0;
      if (r < -512.0) r = -512.0;
      return SAMPLE_W'($rtoi(r >= 0.0 ? r + 0.5 : r - 0.5));
    endfunction
  endclass

  // SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  tr_cfg_t cfg;
  logic restart = 1'b0;
  logic hold = 1'b0;
  logic in_valid = 1'b0;
  sample_t [N-1:0] in_x;
  sample_t [N-1:0] in_y;
  logic out_valid;
  sample_t [N-1:0] out_x;
  sample_t [N-1:0] out_y;
  tr_status_t status;

  always #1 clk = ~clk;

  pdsp_tr #(
      .LANES(LANES)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_cfg    (cfg),
      .i_restart(restart),
      .i_hold   (hold),
      .i_valid  (in_valid),
      .i_x      (in_x),
      .i_y      (in_y),
      .i_move   (in_move),
      .o_valid  (out_valid),
      .o_x      (out_x),
      .o_y      (out_y),
      .o_move   (out_move),
      .o_status (status)
  );

  // STIMULUS STORE AND MODEL STATE
  move_t in_move;
  move_t out_move;
  bit silent;  // converters deliver zeros
  channel chan;
  sample_t stored_x[$];  // every valid input sample since reset
  sample_t stored_y[$];
  real position_q[$];  // model position of every output not yet seen
  int count_line[LATENCY];  // outputs per clock on their way to the gearbox
  longint phase;
  bit primed;
  int occupancy;
  longint input_words;  // valid words since reset
  longint total_outputs;
  int errors;
  int cycle;
  int full_wraps;  // clocks that added outputs to a gearbox holding N-1

  // Measurement
  real err_power;
  real ref_power;
  real ideal_err_power;
  int compared;
  real phase_sum;
  real phase_square;
  int phase_count;
  bit measure;

  // RE-CENTRE MARKS
  // With +marks=K every K-th valid word carries a mark on its sample 0. It is due on the
  // first output whose model base sample is the marked sample or a later one.
  int marks_every;
  longint mark_sample_q[$];
  int mark_symbols_q[$];
  int marks_seen;

  function void model_reset();
    mark_sample_q.delete();
    mark_symbols_q.delete();
    stored_x.delete();
    stored_y.delete();
    position_q.delete();
    for (int i = 0; i < LATENCY; i++) count_line[i] = 0;
    phase = 0;
    primed = 0;
    occupancy = 0;
    input_words = 0;
  endfunction

  function real lagrange(real u, real v, real w, real z, real mu);
    return -mu * (mu - 1) * (mu - 2) / 6.0 * u + (mu + 1) * (mu - 1) * (mu - 2) / 2.0 * v -
        (mu + 1) * mu * (mu - 2) / 2.0 * w + (mu + 1) * mu * (mu - 1) / 6.0 * z;
  endfunction

  function real stored(int pol, int part, longint n);
    sample_t s;
    if (n < 0) return 0.0;
    s = pol == 0 ? stored_x[n] : stored_y[n];
    return part == 0 ? real'(s.re) : real'(s.im);
  endfunction

  function real interpolate(int pol, int part, real position);
    longint base;
    real mu;
    base = longint'($floor(position));
    mu   = position - base;
    mu   = $floor(mu * 1024.0) / 1024.0;
    return lagrange(
        stored(
            pol, part, base - 1
        ),
        stored(
            pol, part, base
        ),
        stored(
            pol, part, base + 1
        ),
        stored(
            pol, part, base + 2
        ),
        mu
    );
  endfunction

  // One clock of the NCO model, for the input presented in this clock
  function int nco_step(bit valid, longint step);
    int count;
    count = 0;
    if (valid) begin
      if (primed) begin
        while (phase + count * step < longint'(N) << 32) begin
          position_q.push_back(real'(input_words - 2) * N + real'(phase + count * step) / TWO32);
          count++;
        end
        phase = phase + count * step - (longint'(N) << 32);
      end
      primed = 1;
    end
    return count;
  endfunction

  task automatic drive_word(bit valid);
    in_move = '0;
    if (valid && marks_every > 0 && input_words % marks_every == longint'(marks_every - 1)) begin
      in_move.valid   = 1'b1;
      in_move.symbols = 4'($urandom_range(3) + 1);
      if ($urandom_range(1)) in_move.symbols = -in_move.symbols;
      mark_sample_q.push_back(input_words * N);
      mark_symbols_q.push_back(int'(in_move.symbols));
    end
    if (valid) begin
      for (int i = 0; i < N; i++) begin
        real t;
        real xr, xi, yr, yi;
        t = real'(input_words * N + i) / FS;
        chan.receive(t, xr, xi, yr, yi);
        in_x[i].re = chan.quantize(xr);
        in_x[i].im = chan.quantize(xi);
        in_y[i].re = chan.quantize(yr);
        in_y[i].im = chan.quantize(yi);
        if (silent) begin
          in_x[i] = '0;
          in_y[i] = '0;
        end
        stored_x.push_back(in_x[i]);
        stored_y.push_back(in_y[i]);
      end
      input_words++;
    end
    in_valid = valid;
  endtask

  // Check one output word against the float interpolator at the model positions
  task automatic check_word();
    int mark_lane;
    int mark_symbols;
    mark_lane = -1;
    for (int i = 0; i < N; i++) begin
      real position;
      real ref_v[4];
      real got[4];
      if (position_q.size() == 0) begin
        $error("cycle %0d: output word with no model position", cycle);
        errors++;
        return;
      end
      position = position_q.pop_front();
      if (mark_sample_q.size() > 0 && longint'($floor(position)) >= mark_sample_q[0]) begin
        void'(mark_sample_q.pop_front());
        mark_symbols = mark_symbols_q.pop_front();
        if (mark_lane >= 0) begin
          $error("cycle %0d: two marks due in one word", cycle);
          errors++;
        end
        mark_lane = i;
      end
      ref_v[0] = interpolate(0, 0, position);
      ref_v[1] = interpolate(0, 1, position);
      ref_v[2] = interpolate(1, 0, position);
      ref_v[3] = interpolate(1, 1, position);
      got[0]   = out_x[i].re;
      got[1]   = out_x[i].im;
      got[2]   = out_y[i].re;
      got[3]   = out_y[i].im;
      total_outputs++;
      if (measure) begin
        real ideal[4];
        real symbol_phase;
        chan.receive(position / FS, ideal[0], ideal[1], ideal[2], ideal[3]);
        for (int k = 0; k < 4; k++) begin
          err_power += (got[k] - ref_v[k]) ** 2;
          ref_power += ref_v[k] ** 2;
          ideal_err_power += (ref_v[k] - ideal[k]) ** 2;
        end
        compared++;
        // Sampling phase in half symbols, folded to (-0.5, 0.5]
        symbol_phase = (position / FS - chan.delay) * BAUD * (1.0 + chan.ppm * 1e-6) * 2.0;
        symbol_phase = symbol_phase - $floor(symbol_phase + 0.5);
        phase_sum += symbol_phase;
        phase_square += symbol_phase ** 2;
        phase_count++;
      end
    end
    if (out_move.valid !== (mark_lane >= 0)) begin
      $error("cycle %0d: mark %0b, model expects %0b", cycle, out_move.valid, mark_lane >= 0);
      errors++;
    end else if (mark_lane >= 0 && (int'(out_move.lane) != mark_lane ||
                                    int'(out_move.symbols) != mark_symbols)) begin
      $error("cycle %0d: mark on lane %0d with %0d symbols, model expects lane %0d with %0d",
             cycle, out_move.lane, out_move.symbols, mark_lane, mark_symbols);
      errors++;
    end else if (mark_lane >= 0) begin
      marks_seen++;
    end
  endtask

  // DETECTOR MODEL
  // Exact block sums from the output words, in the order A_xx, A_yy, L_xx, L_yy, Z re, Z im,
  // L re, L im, and the determinant angle of each block in turns.
  localparam int DETECT = N < 128 ? N : 128;
  localparam int BLOCK = 16;
  localparam int AVERAGE = LANES >= 64 ? 1 : 64 / (1 << $clog2(LANES));  // blocks per angle
  longint block_acc[8];
  longint average_acc[8];
  int average_blocks;
  int block_words;
  localparam int HISTORY = 5;  // reach of the detector prefilter
  localparam int EDGE_WEIGHT[3] = '{1, 2, 1};
  sample_t history_x[HISTORY];  // output samples before the pending word, newest last
  sample_t history_y[HISTORY];
  longint sums_q[$];  // eight per block
  real angle_q[$];
  int detector_errors;
  int detector_checked;
  longint metric_acc;
  int metric_blocks;
  longint norm_q[$];  // block norms waiting for the clock that sums them
  longint metric_q[$];
  int metric_checked;
  int metric_dropped;
  int norms_seen;
  bit pending_valid;
  sample_t [N-1:0] pending_x;
  sample_t [N-1:0] pending_y;

  // Squared norm of a block matrix at the metric scale
  function longint block_norm(longint entry[8]);
    longint total;
    total = 0;
    for (int e = 0; e < 8; e++) begin
      longint v;
      v = entry[e] >>> 10;
      if (v > 32767) v = 32767;
      if (v < -32768) v = -32768;
      total += v * v;
    end
    return total;
  endfunction

  function void detector_reset();
    pending_valid = 0;
    metric_acc = 0;
    metric_blocks = 0;
    norm_q.delete();
    metric_q.delete();
    for (int s = 0; s < 8; s++) block_acc[s] = 0;
    for (int s = 0; s < 8; s++) average_acc[s] = 0;
    average_blocks = 0;
    block_words = 0;
    sums_q.delete();
    angle_q.delete();
  endfunction

  // Band-edge prefilter of one component: taps at 0, -2 and -4 samples with alternating
  // signs, weights summing to 4, rounded and saturated to a sample
  function automatic longint edge_filter(longint raw[HISTORY]);  // raw[j] is j samples back
    longint acc;
    longint rounded;
    acc = 0;
    for (int k = 0; k < 3; k++) acc += (k % 2 == 0 ? 1 : -1) * EDGE_WEIGHT[k] * raw[2*k];
    rounded = (acc + 2) >>> 2;
    if (rounded > 511) rounded = 511;
    if (rounded < -512) rounded = -512;
    return rounded;
  endfunction

  // Filtered element m of the pending word, m from -1 up, component 0 to 3 (x re, x im,
  // y re, y im)
  function automatic longint filtered(int m, int component);
    longint raw[HISTORY];
    for (int j = 0; j < HISTORY; j++) begin
      int index;
      sample_t s;
      index = m - j;
      if (index >= 0) s = component < 2 ? pending_x[index] : pending_y[index];
      else s = component < 2 ? history_x[HISTORY+index] : history_y[HISTORY+index];
      raw[j] = component % 2 == 0 ? longint'(s.re) : longint'(s.im);
    end
    return edge_filter(raw);
  endfunction

  function void history_push();
    for (int i = 0; i < HISTORY; i++) begin
      history_x[i] = i + N < HISTORY ? history_x[i+N] : pending_x[i+N-HISTORY];
      history_y[i] = i + N < HISTORY ? history_y[i+N] : pending_y[i+N-HISTORY];
    end
  endfunction

  // A word seen after one clock enters the detector at the next, where a restart drops it
  function void detector_word();
    longint f[DETECT+1][4];  // element m at index m + 1
    for (int m = -1; m < DETECT; m++) for (int c = 0; c < 4; c++) f[m+1][c] = filtered(m, c);
    for (int m = 0; m < DETECT; m++) begin
      longint xr, xi, yr, yi, axr, axi, ayr, ayi, sign;
      xr   = f[m+1][0];
      xi   = f[m+1][1];
      yr   = f[m+1][2];
      yi   = f[m+1][3];
      axr  = f[m][0];
      axi  = f[m][1];
      ayr  = f[m][2];
      ayi  = f[m][3];
      sign = (m % 2 == 0) ? 1 : -1;
      block_acc[0] += sign * 2 * (xr * xr + xi * xi);
      block_acc[1] += sign * 2 * (yr * yr + yi * yi);
      block_acc[4] += sign * 2 * (xr * yr + xi * yi);
      block_acc[5] += sign * 2 * (xi * yr - xr * yi);
      // pair (m-1, m) carries the sign of m-1
      block_acc[2] -= sign * 2 * (axr * xr + axi * xi);
      block_acc[3] -= sign * 2 * (ayr * yr + ayi * yi);
      block_acc[6] -= sign * (axr * yr + axi * yi + xr * ayr + xi * ayi);
      block_acc[7] -= sign * (axi * yr - axr * yi + xi * ayr - xr * ayi);
    end
    block_words++;
    if (block_words == BLOCK) begin
      for (int s = 0; s < 8; s++) average_acc[s] += block_acc[s];
      average_blocks++;
      if (average_blocks == AVERAGE) begin
        real m_re [4];
        real m_im [4];
        real d_re;
        real d_im;
        m_re[0] = average_acc[0];
        m_im[0] = -average_acc[2];
        m_re[1] = average_acc[4] + average_acc[7];
        m_im[1] = average_acc[5] - average_acc[6];
        m_re[2] = average_acc[4] - average_acc[7];
        m_im[2] = -average_acc[5] - average_acc[6];
        m_re[3] = average_acc[1];
        m_im[3] = -average_acc[3];
        d_re = m_re[0] * m_re[3] - m_im[0] * m_im[3] - (m_re[1] * m_re[2] - m_im[1] * m_im[2]);
        d_im = m_re[0] * m_im[3] + m_im[0] * m_re[3] - (m_re[1] * m_im[2] + m_im[1] * m_re[2]);
        angle_q.push_back($atan2(d_im, d_re) / (2.0 * PI));
        for (int s = 0; s < 8; s++) average_acc[s] = 0;
        average_blocks = 0;
      end
      begin
        longint entry[8];
        entry = '{
            block_acc[0],
            -block_acc[2],
            block_acc[4] + block_acc[7],
            block_acc[5] - block_acc[6],
            block_acc[4] - block_acc[7],
            -block_acc[5] - block_acc[6],
            block_acc[1],
            -block_acc[3]
        };
        norm_q.push_back(block_norm(entry));
      end
      for (int s = 0; s < 8; s++) sums_q.push_back(block_acc[s]);
      for (int s = 0; s < 8; s++) block_acc[s] = 0;
      block_words = 0;
    end
  endfunction

  // METRIC WINDOW MODEL
  // A block's norm joins the window with the length in force in the clock that sums it,
  // and the strobe of that clock is the only signal taken from inside the design. A window
  // that a shorter length leaves past its end is dropped at the next block, which is not
  // summed.
  function void metric_block();
    int window_log;
    longint norm;
    if (norm_q.size() == 0) begin
      $error("cycle %0d: block norm summed with no block in the model", cycle);
      errors++;
      return;
    end
    norm = norm_q.pop_front();
    window_log = cfg.metric_window < 4 ? 0 : cfg.metric_window - 4;
    if (metric_blocks > (1 << window_log) - 1) begin
      metric_acc = 0;
      metric_blocks = 0;
      metric_dropped++;
      return;
    end
    metric_acc += norm;
    if (metric_acc > (longint'(1) << 48) - 1) metric_acc = (longint'(1) << 48) - 1;
    metric_blocks++;
    if (metric_blocks == (1 << window_log)) begin
      longint mean;
      mean = metric_acc >> window_log;
      metric_q.push_back(mean > 64'hffff_ffff ? 64'hffff_ffff : mean);
      metric_acc = 0;
      metric_blocks = 0;
    end
  endfunction

  function void detector_check();
    if (u_dut.block_valid) begin
      if (sums_q.size() == 0) begin
        detector_errors++;
      end else begin
        longint expected[8];
        for (int s = 0; s < 8; s++) expected[s] = sums_q.pop_front();
        for (int s = 0; s < 8; s++) begin
          if (longint'($signed(u_dut.block_sums[s])) != expected[s]) begin
            if (detector_errors < 20)
              $display(
                  "cycle %0d: block sum %0d is %0d, model %0d",
                  cycle,
                  s,
                  longint'($signed(
                      u_dut.block_sums[s]
                  )),
                  expected[s]
              );
            detector_errors++;
          end
        end
      end
    end
    if (u_dut.error_valid && angle_q.size() != 0) begin
      real expected;
      real got;
      real diff;
      expected = angle_q.pop_front();
      got = real'(u_dut.error) / 4096.0;
      diff = got - expected;
      diff = diff - $floor(diff + 0.5);
      detector_checked++;
      if (fabs(diff) > 4.0 / 4096.0) begin
        if (detector_errors < 20)
          $display("cycle %0d: timing error %.5f, model %.5f", cycle, got, expected);
        detector_errors++;
      end
    end
  endfunction

  // CLOCK LOOP
  real ppm;
  int clocks;
  string mode;
  int kp;
  int ki;
  real beta = 0.2;
  real cd = 0.0;
  real dgd_ps = 0.0;
  real snr_db = 0.0;
  bit rrc;
  real carrier_mhz = 0.0;
  int gap_percent;
  int lock_clock;
  int metric_pulses;
  int last_metric_clock;
  int metric_period_errors;
  longint window_outputs;
  longint window_start_word;
  real window_start_symbol;

  task automatic clock_cycle(bit valid);
    longint step;
    int expected_count;
    bit expect_valid;
    bit restart_edge;
    restart_edge = restart;
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $fatal(1, "TEST FAILED");
    end

    // outputs of the previous clock
    if (rst_n) begin
      expected_count = count_line[LATENCY-1];
      if (occupancy == N - 1 && expected_count > 0) full_wraps++;
      expect_valid = occupancy + expected_count >= N;
      if (out_valid !== expect_valid) begin
        $error("cycle %0d: o_valid %0b, model expects %0b (occupancy %0d, count %0d)", cycle,
               out_valid, expect_valid, occupancy, expected_count);
        errors++;
      end
      occupancy = expect_valid ? occupancy + expected_count - N : occupancy + expected_count;
      detector_check();
      if (u_dut.norm_valid && !restart_edge) begin
        metric_block();
        norms_seen++;
      end
      if (pending_valid) begin
        if (!restart_edge) detector_word();
        history_push();
        pending_valid = 0;
      end
      if (restart_edge) detector_reset();
      if (out_move.valid && !out_valid) begin
        $error("cycle %0d: mark without a word", cycle);
        errors++;
      end
      if (out_valid) begin
        check_word();
        pending_valid = 1;
        pending_x = out_x;
        pending_y = out_y;
      end
      if (status.metric_valid) begin
        int period;
        period = BLOCK << ((cfg.metric_window < 4) ? 0 : cfg.metric_window - 4);
        if (last_metric_clock > 0 && cycle - last_metric_clock < period) metric_period_errors++;
        last_metric_clock = cycle;
        metric_pulses++;
        if (metric_q.size() == 0) begin
          $error("cycle %0d: metric pulse with no model window", cycle);
          errors++;
        end else begin
          longint expected;
          expected = metric_q.pop_front();
          metric_checked++;
          if (longint'(status.metric) != expected) begin
            $error("cycle %0d: metric %0d, model %0d", cycle, status.metric, expected);
            errors++;
          end
        end
      end
    end

    // inputs for the next clock
    step = T_NOM + longint'(status.ratio_offset);
    for (int i = LATENCY - 1; i > 0; i--) count_line[i] = count_line[i-1];
    drive_word(valid);
    count_line[0] = rst_n ? nco_step(valid, step) : 0;
    window_outputs += count_line[0];
  endtask

  task automatic apply_reset(int length);
    rst_n = 1'b0;
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      cycle++;
      in_valid = $urandom_range(1);
    end
    in_move = '0;
    model_reset();
    detector_reset();
    for (int i = 0; i < HISTORY; i++) begin
      history_x[i] = '0;
      history_y[i] = '0;
    end
    in_valid = 1'b0;
    rst_n = 1'b1;
  endtask

  function bit gap();
    return $urandom_range(99) < gap_percent;
  endfunction

  // SCENARIOS
  task automatic run_track();
    real expected_offset;
    real ratio_ppm;
    int  offset_now;
    real evm;
    real ideal_evm;
    real rms_phase;
    real mean_phase;
    real expected_outputs;
    int  settle;
    settle = clocks / 2;
    lock_clock = -1;
    for (int c = 0; c < clocks; c++) begin
      clock_cycle(!gap());
      if (lock_clock < 0 && status.lock) lock_clock = c;
      if (c == settle) begin
        measure = 1;
        window_outputs = 0;
        window_start_word = input_words;
      end
    end
    if (lock_clock < 0) begin
      $error("no lock within %0d clocks", clocks);
      errors++;
    end
    expected_offset = -ppm * 1e-6 * real'(T_NOM);
    offset_now = status.ratio_offset;
    ratio_ppm = real'(offset_now) / real'(T_NOM) * 1e6;
    $display("lock at clock %0d, ratio offset %0d (%.2f ppm), expected %.0f", lock_clock,
             offset_now, ratio_ppm, expected_offset);
    if (fabs(ratio_ppm + ppm) > 10.0) begin
      $error("ratio offset %.2f ppm, transmitter at %.2f ppm", ratio_ppm, ppm);
      errors++;
    end
    evm = 10.0 * $log10(err_power / ref_power);
    ideal_evm = 10.0 * $log10(ideal_err_power / ref_power);
    mean_phase = phase_sum / phase_count;
    rms_phase = $sqrt(phase_square / phase_count - mean_phase ** 2);
    $display("outputs %0d, compared %0d, RTL against float interpolator %.1f dB", total_outputs,
             compared, evm);
    $display("float interpolator against noise-free channel %.1f dB", ideal_evm);
    $display("sampling phase mean %.4f, rms %.4f output samples", mean_phase, rms_phase);
    if (compared == 0 || evm > -40.0) begin
      $error("RTL output error %.1f dB exceeds the -40 dB bound", evm);
      errors++;
    end
    if (fabs(mean_phase) > 0.05 || rms_phase > 0.05) begin
      $error("sampling phase off centre: mean %.4f rms %.4f", mean_phase, rms_phase);
      errors++;
    end
    // Outputs since the window opened against two per transmitted symbol
    expected_outputs = 2.0 * real'(input_words - window_start_word) * N / FS * BAUD *
        (1.0 + ppm * 1e-6);
    $display("outputs in locked window %0d, two per symbol %.1f", window_outputs, expected_outputs);
    if (fabs(real'(window_outputs) - expected_outputs) > 3.0) begin
      $error("locked output count %0d differs from %.1f", window_outputs, expected_outputs);
      errors++;
    end
    if (full_wraps == 0) begin
      $error("the gearbox never took outputs while holding N-1");
      errors++;
    end
    $display("clocks adding outputs at full occupancy: %0d", full_wraps);
    if (metric_pulses == 0 || metric_period_errors != 0) begin
      $error("metric pulses %0d, short periods %0d", metric_pulses, metric_period_errors);
      errors++;
    end
  endtask

  // Mean detector output with the loop held, at a channel delay of offset output samples
  task automatic detector_mean(real offset, int blocks, output real mean);
    real sum;
    int  seen;
    chan.delay = -offset / (2.0 * BAUD);
    apply_reset(4);
    hold = 1'b1;
    sum  = 0.0;
    seen = 0;
    for (int c = 0; c < (blocks + 20) * BLOCK * AVERAGE + 200 && seen < blocks + 8; c++) begin
      clock_cycle(1'b1);
      if (u_dut.error_valid) begin
        if (seen >= 8) sum += real'(u_dut.error) / 4096.0;
        seen++;
      end
    end
    mean = sum / (seen - 8);
  endtask

  task automatic run_dgd();
    real dgds [3];
    real gains[3];
    dgds = '{0.0, 16e-12, 49.5e-12};
    for (int d = 0; d < 3; d++) begin
      real low;
      real high;
      chan.dgd = dgds[d];
      detector_mean(-0.1, 150, low);
      detector_mean(0.1, 150, high);
      gains[d] = (high - low) / 0.2;
      $display("DGD %.1f ps: mean error %.4f at -0.1, %.4f at +0.1, gain %.3f", dgds[d] * 1e12,
               low, high, gains[d]);
    end
    if (gains[0] < 0.8 || gains[0] > 1.25) begin
      $error("zero-DGD detector gain %.3f outside 0.8 to 1.25", gains[0]);
      errors++;
    end
    for (int d = 1; d < 3; d++) begin
      real ratio_db;
      ratio_db = 20.0 * $log10(gains[d] / gains[0]);
      $display("DGD %.1f ps gain against zero DGD: %.2f dB", dgds[d] * 1e12, ratio_db);
      if (fabs(ratio_db) > 1.0) begin
        $error("detector gain at %.1f ps is %.2f dB from zero DGD, bound 1 dB", dgds[d] * 1e12,
               ratio_db);
        errors++;
      end
    end
  endtask

  task automatic run_reset();
    // traffic, reset in mid-traffic, a restart and a hold, then tracking again
    for (int c = 0; c < clocks / 4; c++) clock_cycle(!gap());
    apply_reset(3);
    for (int c = 0; c < clocks / 4; c++) clock_cycle(!gap());
    restart = 1'b1;
    for (int c = 0; c < 5; c++) clock_cycle(!gap());
    restart = 1'b0;
    if (status.lock) begin
      $error("lock still set after restart");
      errors++;
    end
    hold = 1'b1;
    for (int c = 0; c < 200; c++) begin
      clock_cycle(!gap());
      if (c > 4 && status.ratio_offset != 0) begin
        $error("cycle %0d: ratio offset not zero during hold", cycle);
        errors++;
        break;
      end
    end
    hold = 1'b0;
    run_track();
  endtask

  // Lock, then silence at the input, then the signal again. Without a clock tone the
  // step must stay where it was and the lock must drop.
  task automatic run_silence();
    int held_offset;
    for (int c = 0; c < clocks / 2; c++) clock_cycle(1'b1);
    if (!status.lock) begin
      $error("no lock before the silence");
      errors++;
    end
    silent = 1;
    for (int c = 0; c < 3000; c++) begin
      clock_cycle(1'b1);
      // The last group with signal reaches the step within about 96 clocks.
      if (c == 100) held_offset = status.ratio_offset;
      if (c > 100 && status.ratio_offset != held_offset) begin
        $error("cycle %0d: ratio offset moved from %0d to %0d in silence", cycle, held_offset,
               status.ratio_offset);
        errors++;
        break;
      end
    end
    $display("ratio offset held at %0d in silence, lock %0b", held_offset, status.lock);
    if (status.lock) begin
      $error("lock still set after 3,000 clocks of silence");
      errors++;
    end
    silent = 0;
    run_track();
  endtask

  // METRIC WINDOW CHANGES
  // The window length changes in a clock without a block, so that the model and the design
  // sum every block with the same length.
  task automatic run_blocks(int count);
    int start;
    start = norms_seen;
    while (norms_seen - start < count) clock_cycle(1'b1);
  endtask

  task automatic change_window(int length);
    clock_cycle(1'b1);
    cfg.metric_window = 5'(length);
  endtask

  // The next metric must come exactly at the given block after the call.
  task automatic expect_metric(int count, string what);
    int start_norms;
    int start_pulses;
    start_norms  = norms_seen;
    start_pulses = metric_pulses;
    while (metric_pulses == start_pulses && norms_seen - start_norms <= count + 1)
      clock_cycle(1'b1);
    if (metric_pulses == start_pulses) begin
      $error("%s: no metric within %0d blocks", what, count + 1);
      errors++;
    end else if (norms_seen - start_norms != count) begin
      $error("%s: metric after %0d blocks, expected %0d", what, norms_seen - start_norms, count);
      errors++;
    end else begin
      $display("%s: metric after %0d blocks", what, count);
    end
  endtask

  task automatic run_window();
    cfg.metric_window = 5'd10;
    expect_metric(64, "first window of 64 blocks");

    // shortened below the blocks already summed
    run_blocks(20);
    change_window(5);
    expect_metric(3, "window of 2 blocks after 20 of 64");
    for (int i = 0; i < 3; i++) expect_metric(2, "window of 2 blocks");

    // lengthened at a window boundary
    change_window(8);
    expect_metric(16, "window of 16 blocks");

    // shortened above the blocks already summed
    run_blocks(3);
    change_window(7);
    expect_metric(5, "window of 8 blocks after 3 of 16");

    // lengthened inside a window
    run_blocks(2);
    change_window(9);
    expect_metric(30, "window of 32 blocks after 2 of 8");

    // shortened to exactly the blocks already summed, then far below them
    run_blocks(1);
    change_window(5);
    expect_metric(1, "window of 2 blocks after 1 of 32");
    change_window(9);
    run_blocks(7);
    change_window(5);
    expect_metric(3, "window of 2 blocks after 7 of 32");
    expect_metric(2, "window of 2 blocks");

    clock_cycle(1'b1);
    if (metric_q.size() != 0) begin
      $error("%0d model windows left without a metric", metric_q.size());
      errors++;
    end
    if (metric_dropped != 2) begin
      $error("%0d windows dropped, the sequence drops 2", metric_dropped);
      errors++;
    end
  endtask

  initial begin
    silent = 0;
    if (!$value$plusargs("mode=%s", mode)) mode = "track";
    if (!$value$plusargs("ppm=%f", ppm)) ppm = 100.0;
    if (!$value$plusargs("clocks=%d", clocks)) clocks = 20000;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("marks=%d", marks_every)) marks_every = 0;
    marks_seen = 0;
    in_move = '0;
    kp = N >= 128 ? 14 : 12;
    ki = 18;
    void'($value$plusargs("kp=%d", kp));
    void'($value$plusargs("ki=%d", ki));
    cfg.kp_shift = 5'(kp);
    cfg.ki_shift = 5'(ki);
    cfg.metric_window = 5'd6;
    cfg.lock_thresh = 16'd6554;  // mean |e| of 0.1 sample
    chan = new(2 * clocks * N / 2 + 20000);
    chan.ppm = ppm;
    chan.sigma = 3.0;
    chan.delay = 0.3 / BAUD;
    // A channel of the random scenarios: roll-off, residual dispersion in ps/nm, DGD in
    // ps at 45 degrees, and Es/N0 in dB, noise white over the converter band.
    // +rrc gives the transmitter's root-raised-cosine spectrum and +carrier_mhz a carrier
    // offset, as pdsp_tr sees them in the receiver.
    rrc = $test$plusargs("rrc");
    if ($value$plusargs("beta=%f", beta) | $value$plusargs("cd=%f", cd) | rrc)
      chan.make_pulse(beta, cd, rrc);
    if ($value$plusargs("carrier_mhz=%f", carrier_mhz)) chan.carrier = carrier_mhz * 1e6;
    if ($value$plusargs("dgd=%f", dgd_ps)) chan.dgd = dgd_ps * 1e-12;
    if ($value$plusargs("snr=%f", snr_db)) begin
      chan.sigma = AMPLITUDE * $sqrt((1.0 - beta / 4.0) * FS / BAUD / (10.0 ** (snr_db / 10.0)));
    end
    errors = 0;
    detector_errors = 0;
    detector_checked = 0;
    metric_checked = 0;
    metric_dropped = 0;
    norms_seen = 0;
    cycle = 0;
    measure = 0;
    err_power = 0.0;
    ref_power = 0.0;
    ideal_err_power = 0.0;
    compared = 0;
    phase_sum = 0.0;
    phase_square = 0.0;
    phase_count = 0;
    total_outputs = 0;
    full_wraps = 0;
    metric_pulses = 0;
    last_metric_clock = 0;
    metric_period_errors = 0;
    window_outputs = 0;
    $display("mode %s, LANES %0d, ppm %.1f, clocks %0d, kp %0d, ki %0d", mode, LANES, ppm, clocks,
             kp, ki);
    $display(
        "roll-off %.2f%s, dispersion %.0f ps/nm, DGD %.1f ps, noise %.2f LSB, carrier %.0f MHz",
        beta, rrc ? " root" : "", cd, chan.dgd * 1e12, chan.sigma, carrier_mhz);
    apply_reset(5);
    case (mode)
      "track":   run_track();
      "dgd": begin
        chan.ppm   = 0.0;
        chan.sigma = 0.0;
        run_dgd();
      end
      "reset":   run_reset();
      "silence": run_silence();
      "window":  run_window();
      default: begin
        $error("unknown mode %s", mode);
        errors++;
      end
    endcase
    $display("detector blocks checked %0d, mismatches %0d, metric windows checked %0d",
             detector_checked, detector_errors, metric_checked);
    if (detector_errors != 0 || detector_checked == 0 || metric_checked == 0) begin
      $error("detector sums or angles differ from the model");
      errors++;
    end
    if (marks_every > 0) begin
      $display("marks checked: %0d", marks_seen);
      if (marks_seen == 0) begin
        $error("no mark checked");
        errors++;
      end
    end
    if (errors != 0) begin
      $display("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
