// Serial reference of foe, cpe and unwrap, written from their interface sections.
package carrier_model_pkg;
  import pdsp_pkg::*;

  typedef struct {
    int psi;
    int mag;
    int phi;
  } symbol_t;

  typedef struct {
    int tag;
    int freq;
    bit step;
    symbol_t sym[2][];
  } beat_t;

  typedef struct {
    int tag;
    int theta[2][];
    int dec[2][];
    int llr0[2][];
    int llr1[2][];
    int rel[2][];
    bit jump[2][];
    int freq;
    bit step;
  } soft_beat_t;

  localparam int ATAN[10] = '{2048, 1209, 639, 324, 163, 81, 41, 20, 10, 5};
  localparam int WEIGHT[11] = '{1, 1, 2, 3, 4, 8, 4, 3, 2, 1, 1};

  // CORDIC
  function automatic void cordic(input int re, input int im, output int z6, output int z10,
                                 output int x10);
    int x, y, z, nx, ny;
    x = 4 * re;
    y = 4 * im;
    z = 0;
    if (re < 0) begin
      x = -x;
      y = -y;
      z = 8192;
    end
    for (int i = 0; i < 10; i++) begin
      if (y >= 0) begin
        nx = x + (y >>> i);
        ny = y - (x >>> i);
        z  = z + ATAN[i];
      end else begin
        nx = x - (y >>> i);
        ny = y + (x >>> i);
        z  = z - ATAN[i];
      end
      x = nx;
      y = ny;
      z = z & 16383;
      if (i == 5) z6 = z;
    end
    z10 = z;
    x10 = x;
  endfunction

  // TABLE
  function automatic int table_value(input int j);
    real v;
    v = 255.0 * $cos(3.14159265358979323846 * j / 512.0);
    return int'($floor(v + 0.5));
  endfunction

  function automatic void cos_sin(input int e, output int c, output int s);
    int q, i;
    q = (e >> 8) & 3;
    i = e & 255;
    case (q)
      0: begin
        c = table_value(i);
        s = table_value(256 - i);
      end
      1: begin
        c = -table_value(256 - i);
        s = table_value(i);
      end
      2: begin
        c = -table_value(i);
        s = -table_value(256 - i);
      end
      default: begin
        c = table_value(256 - i);
        s = -table_value(i);
      end
    endcase
  endfunction

  // Step detector term, 15·cos(2π·j/64) rounded
  function automatic int detect_term(input int j);
    return int'($floor(15.0 * $cos(3.14159265358979323846 * j / 32.0) + 0.5));
  endfunction

  function automatic longint mean_of(input longint sum, input int terms, input int frac);
    int shift;
    longint recip;
    shift = 16 + $clog2(terms);
    recip = ((longint'(1) << (shift + 1)) / terms + 1) / 2;
    return (sum * recip + (longint'(1) << (shift - 1 - frac))) >>> (shift - frac);
  endfunction

  class carrier_model;
    int lanes;
    int ahead;
    foe_cfg_t foe_cfg;
    unwrap_cfg_t unwrap_cfg;

    // foe state
    longint est;
    int beat_index, block_index, bound_count, epoch;
    int loss_count;  // blocks in a row above lock_off while locked
    bit lock, mode;
    bit settling;
    bit calm;  // the last update was taken at normal gain
    bit loud;  // the settling episode flags its beats
    longint base;  // estimate before the settling episode
    longint fifo[$];
    int psi_prev[2], coarse_prev[2];
    bit has_prev;
    longint block_sum, block_abs;
    int block_freq;
    int bound_restarts, lock_losses;
    int high_blocks;  // blocks above lock_off, locked or not
    int detect_cos[$], detect_sin[$], detect_angle[$];
    int detect_beats, detect_hold;
    int beat_epochs[$];
    int theta_prev[2];
    bit theta_has_prev;
    int fb_index;
    longint fb_sum;

    // cpe state
    int angles[2][$];
    beat_t held[$];

    // unwrap state
    int phi_prev[2], quadrant[2];
    int u_beat_index, u_block_index;
    longint mu, nu, scale;
    longint u_abs_sum, u_dev_sum;
    longint u_fifo_mean[$], u_fifo_spread[$];

    // expected streams
    beat_t foe_out[$];
    beat_t cpe_out[$];
    soft_beat_t unwrap_out[$];

    function new(int lanes_in);
      lanes = lanes_in;
      ahead = (5 + lanes - 1) / lanes;
    endfunction

    function void reset();
      est = 0;
      beat_index = 0;
      block_index = 0;
      bound_count = 0;
      loss_count = 0;
      lock = 0;
      mode = foe_cfg.aposteriori;
      settling = 1;
      calm = 0;
      loud = 1;
      base = 0;
      fifo.delete();
      psi_prev = '{0, 0};
      coarse_prev = '{0, 0};
      has_prev = 0;
      detect_cos.delete();
      detect_sin.delete();
      detect_angle.delete();
      detect_beats = 0;
      detect_hold = 0;
      beat_epochs.delete();
      theta_prev = '{0, 0};
      theta_has_prev = 0;
      fb_index = 0;
      epoch = 0;
      for (int p = 0; p < 2; p++) begin
        angles[p].delete();
        repeat (ahead * lanes) angles[p].push_back(0);
      end
      held.delete();
      phi_prev = '{0, 0};
      quadrant = '{0, 0};
      u_beat_index = 0;
      u_block_index = 0;
      mu = 0;
      nu = 0;
      scale = 4096;
      u_fifo_mean.delete();
      u_fifo_spread.delete();
      foe_out.delete();
      cpe_out.delete();
      unwrap_out.delete();
    endfunction

    function void restart();
      est = 0;
      beat_index = 0;
      block_index = 0;
      bound_count = 0;
      loss_count = 0;
      lock = 0;
      mode = foe_cfg.aposteriori;
      settling = 1;
      calm = 0;
      loud = 1;
      fifo.delete();
      fb_index = 0;
      epoch++;
    endfunction

    // FOE
    function void foe_beat(input int tag, input int re[2][], input int im[2][]);
      beat_t b;
      int commit_blocks;
      int freq, coarse_freq, coarse_sum;
      int beat_cos, beat_sin;
      bit detected;
      longint delta_sum, abs_sum;
      commit_blocks = mode ? 4 : 2;
      if (beat_index == 0 && block_index >= commit_blocks) begin
        longint innovation, magnitude, next, limit;
        int shift;
        longint lag, prior;
        bit fast, bound, restart_now, stepped, far;
        limit = longint'(FREQ_LIMIT) * 256;
        prior = est;
        innovation = fifo[0] - est;
        lag = fifo[0] - (settling ? base : est);
        far = lag > (longint'(foe_cfg.follow_level) << 10)
            || -lag > (longint'(foe_cfg.follow_level) << 10);
        void'(fifo.pop_front());
        magnitude = innovation < 0 ? -innovation : innovation;
        fast = magnitude > (longint'(foe_cfg.fast_thresh) << 10)
            || settling && magnitude > (longint'(foe_cfg.fast_thresh) << 9);
        shift = fast ? foe_cfg.m_fast : foe_cfg.m;
        next = est + (innovation >>> shift);
        if (next > limit) next = limit;
        if (next < -limit) next = -limit;
        bound = next == limit || next == -limit;
        restart_now = bound && foe_cfg.bound_updates != 0 && bound_count + 1 >= foe_cfg.bound_updates;
        if (restart_now) begin
          bound_restarts++;
          if (lock) lock_losses++;
          restart();
        end else begin
          est = next;
          bound_count = bound ? (bound_count == 255 ? 255 : bound_count + 1) : 0;
          stepped = magnitude > 3 * (longint'(foe_cfg.step_thresh) << 9);
          loud = settling ? loud || far : far;
          if (!settling) base = prior;
          if (!fast && !bound && calm) settling = 0;
          calm = !fast && !bound && !stepped;
          if (stepped) settling = 1;
        end
      end
      freq = int'(est >>> 8);
      b.tag = tag;
      b.freq = freq;
      coarse_freq = (freq + 128) >>> 8;
      coarse_sum = 0;
      delta_sum = 0;
      abs_sum = 0;
      beat_cos = 0;
      beat_sin = 0;
      for (int p = 0; p < 2; p++) begin
        b.sym[p] = new[lanes];
        for (int l = 0; l < lanes; l++) begin
          int z6, z10, x10, psi, coarse, previous, previous_coarse, d8, d, j;
          cordic(re[p][l], im[p][l], z6, z10, x10);
          psi = ((z10 + 8) >> 4) & 1023;
          coarse = z6 >> 6;
          b.sym[p][l].psi = psi;
          b.sym[p][l].mag = x10 >> 3;
          b.sym[p][l].phi = 0;
          previous = l == 0 ? psi_prev[p] : b.sym[p][l-1].psi;
          previous_coarse = l == 0 ? coarse_prev[p] : 0;
          if (l > 0) begin
            int zz6, zz10, xx10;
            cordic(re[p][l-1], im[p][l-1], zz6, zz10, xx10);
            previous_coarse = zz6 >> 6;
          end
          d8 = ((coarse - previous_coarse - coarse_freq + 32) & 63) - 32;
          d  = (((psi - previous) * 64 - freq + 8192) & 16383) - 8192;
          j  = (coarse - previous_coarse) & 63;
          if (l == 0 && !has_prev) begin
            d8 = 0;
            d  = 0;
            j  = 0;
          end
          beat_cos += detect_term(j);
          beat_sin += detect_term((j - 16) & 63);
          coarse_sum += d8;
          delta_sum += d;
          abs_sum += d < 0 ? -d : d;
          if (l == lanes - 1) begin
            psi_prev[p] = psi;
            coarse_prev[p] = coarse;
          end
        end
      end
      has_prev = 1;
      detected = step_detector(freq, beat_cos, beat_sin);
      b.step = 4 * (coarse_sum < 0 ? -coarse_sum : coarse_sum) > foe_cfg.step_thresh * 2 * lanes
          || freq == FREQ_LIMIT || freq == -FREQ_LIMIT
          || settling && (foe_cfg.follow_level == 0 || loud) || detected;

      if (beat_index == 0) begin
        block_sum  = 0;
        block_abs  = 0;
        block_freq = freq;
      end
      block_sum += delta_sum;
      block_abs += abs_sum;
      if (beat_index == 15) begin
        if (block_abs > longint'(foe_cfg.lock_off) * 2048 * lanes) high_blocks++;
        if (!lock && block_abs < longint'(foe_cfg.lock_on) * 2048 * lanes) lock = 1;
        else if (lock && block_abs > longint'(foe_cfg.lock_off) * 2048 * lanes) begin
          loss_count++;
          if (loss_count == 8) begin
            lock = 0;
            loss_count = 0;
            lock_losses++;
          end
        end else loss_count = 0;
        if (!mode) fifo.push_back(longint'(block_freq) * 256 + mean_of(block_sum, 32 * lanes, 8));
      end
      beat_index = (beat_index + 1) % 16;
      if (beat_index == 0 && block_index != 7) block_index++;
      beat_epochs.push_back(epoch);
      foe_out.push_back(b);
      cpe_beat(b);
    endfunction

    // Step detector of one beat: window of the last W beats, decision delayed by four beats
    function bit step_detector(input int freq, input int beat_cos, input int beat_sin);
      int window_beats, window_cos, window_sin, z6, z10, x10, residual, carrier, magnitude;
      bit hit, flag;
      window_beats = (128 + lanes - 1) / lanes;
      hit = 0;
      if (detect_beats >= 4) begin
        residual = ((detect_angle[0] - freq + 8192) & 16383) - 8192;
        carrier = freq + residual;
        magnitude = residual < 0 ? -residual : residual;
        hit = magnitude > 24 * int'(foe_cfg.step_thresh) || carrier > FREQ_LIMIT
            || carrier < -FREQ_LIMIT;
        void'(detect_angle.pop_front());
      end
      flag = hit || detect_hold != 0;
      if (hit) detect_hold = window_beats - 1;
      else if (detect_hold != 0) detect_hold--;
      detect_cos.push_back(beat_cos);
      detect_sin.push_back(beat_sin);
      if (detect_cos.size() > window_beats) begin
        void'(detect_cos.pop_front());
        void'(detect_sin.pop_front());
      end
      window_cos = detect_cos.sum();
      window_sin = detect_sin.sum();
      cordic(window_cos, window_sin, z6, z10, x10);
      detect_angle.push_back(z6);
      if (detect_beats < 4) detect_beats++;
      return flag;
    endfunction

    function void foe_feedback(input int theta[2][]);
      int beat_epoch;
      bit counted;
      longint sum;
      beat_epoch = beat_epochs.pop_front();
      counted = beat_epoch == epoch;
      sum = 0;
      for (int p = 0; p < 2; p++) begin
        for (int l = 0; l < lanes; l++) begin
          int previous, step;
          previous = l == 0 ? theta_prev[p] : theta[p][l-1];
          step = ((theta[p][l] - previous + 512) & 1023) - 512;
          if (l == 0 && !theta_has_prev) step = 0;
          sum += 64 * step;
        end
        theta_prev[p] = theta[p][lanes-1];
      end
      theta_has_prev = 1;
      if (!counted) return;
      if (fb_index == 0) fb_sum = 0;
      fb_sum += sum;
      if (fb_index == 15 && mode) fifo.push_back(mean_of(fb_sum, 32 * lanes, 8));
      fb_index = (fb_index + 1) % 16;
    endfunction

    // CPE
    function void cpe_beat(input beat_t b);
      for (int p = 0; p < 2; p++)
      for (int l = 0; l < lanes; l++) angles[p].push_back(b.sym[p][l].psi);
      held.push_back(b);
      if (held.size() > ahead) begin
        beat_t r;
        int base;
        r = held.pop_front();
        base = ahead * lanes;
        for (int p = 0; p < 2; p++) begin
          for (int l = 0; l < lanes; l++) begin
            int sum_c, sum_s, z6, z10, x10;
            sum_c = 0;
            sum_s = 0;
            for (int k = 0; k < 11; k++) begin
              int d, c, u, cv, sv;
              d = k - 5;
              c = (r.freq * d + 32) >>> 6;
              u = (angles[p][base+l+d] - c) & 255;
              cos_sin(4 * u, cv, sv);
              sum_c += WEIGHT[k] * cv;
              sum_s += WEIGHT[k] * sv;
            end
            cordic(-sum_c, -sum_s, z6, z10, x10);
            r.sym[p][l].phi = ((z10 + 32) >> 6) & 255;
          end
          repeat (lanes) void'(angles[p].pop_front());
        end
        cpe_out.push_back(r);
        unwrap_beat(r);
      end
    endfunction

    // UNWRAP
    function void unwrap_beat(input beat_t b);
      soft_beat_t s;
      longint abs_sum, dev_sum;
      longint mu_used, scale_used;
      if (u_beat_index == 0 && u_block_index >= 2) begin
        longint mean_new, spread_new, scale_new, step, power, target;
        mean_new   = mu + ((u_fifo_mean[0] - mu) >>> unwrap_cfg.snr_shift);
        spread_new = nu + ((u_fifo_spread[0] - nu) >>> unwrap_cfg.snr_shift);
        void'(u_fifo_mean.pop_front());
        void'(u_fifo_spread.pop_front());
        power  = scale * nu * nu;
        target = (mu * unwrap_cfg.llr_target) << 16;
        step   = scale >> unwrap_cfg.snr_shift;
        if (step == 0) step = 1;
        if (power < target) scale_new = scale + step > 65535 ? 65535 : scale + step;
        else if (power > target) scale_new = scale - step < 1 ? 1 : scale - step;
        else scale_new = scale;
        mu = mean_new;
        nu = spread_new;
        scale = scale_new;
      end
      mu_used = mu;
      scale_used = scale;
      s.tag = b.tag;
      s.freq = b.freq;
      s.step = b.step;
      abs_sum = 0;
      dev_sum = 0;
      for (int p = 0; p < 2; p++) begin
        s.theta[p] = new[lanes];
        s.dec[p]   = new[lanes];
        s.llr0[p]  = new[lanes];
        s.llr1[p]  = new[lanes];
        s.rel[p]   = new[lanes];
        s.jump[p]  = new[lanes];
        for (int l = 0; l < lanes; l++) begin
          int phi, previous, diff, n, distance, margin, e, c, sn, a[2];
          phi = b.sym[p][l].phi;
          previous = l == 0 ? phi_prev[p] : b.sym[p][l-1].phi;
          diff = 64 * (phi - previous) - b.freq;
          n = diff < -8192 ? 1 : (diff > 8192 ? -1 : 0);
          distance = diff < 0 ? -diff : diff;
          margin = distance >= 8192 ? distance - 8192 : 8192 - distance;
          quadrant[p] = (quadrant[p] + n) & 3;
          s.theta[p][l] = (phi + 256 * quadrant[p]) & 1023;
          s.jump[p][l] = n != 0;
          s.rel[p][l] = (margin >> 6) > 255 ? 255 : margin >> 6;
          e = (b.sym[p][l].psi - s.theta[p][l]) & 1023;
          s.dec[p][l] = ((e >> 9) << 1) | (((e >> 9) ^ (e >> 8)) & 1);
          cos_sin(e, c, sn);
          a[0] = (b.sym[p][l].mag * c) >>> 8;
          a[1] = (b.sym[p][l].mag * sn) >>> 8;
          for (int axis = 0; axis < 2; axis++) begin
            longint scaled;
            int magnitude;
            longint deviation;
            scaled = (longint'(a[axis]) * scale_used + 32768) >>> 16;
            if (scaled > 127) scaled = 127;
            if (scaled < -127) scaled = -127;
            if (axis == 0) s.llr0[p][l] = int'(scaled);
            else s.llr1[p][l] = int'(scaled);
            magnitude = a[axis] < 0 ? -a[axis] : a[axis];
            deviation = 16 * magnitude - mu_used;
            abs_sum += magnitude;
            dev_sum += deviation < 0 ? -deviation : deviation;
          end
        end
        phi_prev[p] = b.sym[p][lanes-1].phi;
      end
      if (u_beat_index == 0) begin
        u_abs_sum = 0;
        u_dev_sum = 0;
      end
      u_abs_sum += abs_sum;
      u_dev_sum += dev_sum;
      if (u_beat_index == 15) begin
        longint m, v;
        m = mean_of(u_abs_sum, 64 * lanes, 4);
        v = mean_of(u_dev_sum, 64 * lanes, 0);
        u_fifo_mean.push_back(m > 65535 ? 65535 : m);
        u_fifo_spread.push_back(v > 65535 ? 65535 : v);
      end
      u_beat_index = (u_beat_index + 1) % 16;
      if (u_beat_index == 0 && u_block_index != 2) u_block_index++;
      unwrap_out.push_back(s);
      foe_feedback(s.theta);
    endfunction
  endclass

endpackage
