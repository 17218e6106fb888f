class unwrap_model #(
    int LANES = 16
);
  typedef cpe_model#(LANES)::beat_t in_t;

  typedef struct packed {
    beat_side_t side;
    soft_sym_t [LANES-1:0] x;
    soft_sym_t [LANES-1:0] y;
  } beat_t;

  typedef struct packed {
    tag_t tag;
    fb_sym_t [LANES-1:0] x;
    fb_sym_t [LANES-1:0] y;
  } fb_t;

  typedef struct packed {
    logic  valid;
    beat_t beat;
  } item_t;

  localparam int BLOCK_BEATS = 16;
  localparam int TERMS = 4 * BLOCK_BEATS * LANES;
  localparam int RS = 16 + $clog2(TERMS);
  localparam longint RECIPROCAL = ((64'sd1 <<< RS) + TERMS / 2) / TERMS;

  typedef struct {
    int unsigned block;
    longint mean_amp;
    longint mean_dev;
  } pending_t;

  unwrap_cfg_t cfg;

  // STATE
  int unsigned pred_phi[2];
  int unsigned pred_quadrant[2];
  int unsigned count;
  longint sum_amp;
  longint sum_dev;
  longint mu;
  longint nu;
  longint gain;
  pending_t pending[$];

  beat_t out_q[$];
  fb_t fb_q[$];
  fb_t fb_next[$];
  item_t next_q[$];

  function new(unwrap_cfg_t unwrap_cfg);
    cfg = unwrap_cfg;
    reset();
  endfunction

  function void reset();
    pred_phi = '{0, 0};
    pred_quadrant = '{0, 0};
    count = 0;
    sum_amp = 0;
    sum_dev = 0;
    mu = 0;
    nu = 0;
    gain = 4096;
    pending.delete();
    out_q.delete();
    fb_q.delete();
    fb_next.delete();
    next_q.delete();
  endfunction

  function longint clamp_llr(longint value);
    if (value > 127) return 127;
    if (value < -127) return -127;
    return value;
  endfunction

  function longint limit16(longint value);
    return value > 65535 ? 65535 : value;
  endfunction

  // SCALE UPDATE
  function void block_start(int unsigned block);
    longint p, q, s, next_mu, next_nu;
    if (pending.size() == 0 || pending[0].block != block) return;
    next_mu = mu + ((pending[0].mean_amp - mu) >>> cfg.snr_shift);
    next_nu = nu + ((pending[0].mean_dev - nu) >>> cfg.snr_shift);
    void'(pending.pop_front());
    p = gain * nu * nu;
    q = mu * longint'(cfg.llr_target) * 65536;
    s = gain >> cfg.snr_shift;
    if (s < 1) s = 1;
    if (p < q) gain = gain + s > 65535 ? 65535 : gain + s;
    else if (p > q) gain = gain - s < 1 ? 1 : gain - s;
    mu = next_mu;
    nu = next_nu;
  endfunction

  // SYMBOL
  function automatic void symbol(int pol, cpe_sym_t in, longint w, output soft_sym_t decided,
                                 output fb_sym_t fb, inout longint amp, inout longint dev);
    longint d, a0, a1;
    int n, c, s;
    int unsigned quadrant, theta, e;
    d = 64 * (longint'(in.phi) - longint'(pred_phi[pol])) - w;
    n = d < -8192 ? 1 : d > 8192 ? -1 : 0;
    quadrant = unsigned'(int'(modulo(longint'(pred_quadrant[pol]) + n, 4)));
    theta = (int'(in.phi) + 256 * quadrant) % 1024;
    decided.jump = n != 0;
    decided.rel = rel_t'((abs_value(abs_value(d) - 8192) >> 6) > 255 ?
                         255 : (abs_value(abs_value(d) - 8192) >> 6));
    e = unsigned'(int'(modulo(longint'(in.psi) - longint'(theta), 1024)));
    decided.dec = {e[9], e[9] ^ e[8]};
    cos_sin(e, c, s);
    a0 = (longint'(in.mag) * c) >>> 8;
    a1 = (longint'(in.mag) * s) >>> 8;
    decided.llr0 = llr_t'(clamp_llr((a0 * gain + 32768) >>> 16));
    decided.llr1 = llr_t'(clamp_llr((a1 * gain + 32768) >>> 16));
    amp += abs_value(a0) + abs_value(a1);
    dev += abs_value(16 * abs_value(a0) - mu) + abs_value(16 * abs_value(a1) - mu);
    fb.theta = angle_t'(theta);
    fb.dec = decided.dec;
    pred_phi[pol] = in.phi;
    pred_quadrant[pol] = quadrant;
  endfunction

  // BEAT
  function void push_beat(in_t beat);
    beat_t out;
    fb_t fb;
    int unsigned position;
    if (count % BLOCK_BEATS == 0) block_start(count / BLOCK_BEATS);
    position = count % BLOCK_BEATS;
    out.side = beat.side;
    fb.tag   = beat.side.tag;
    for (int lane = 0; lane < LANES; lane++)
    symbol(0, beat.x[lane], longint'(beat.side.freq), out.x[lane], fb.x[lane], sum_amp, sum_dev);
    for (int lane = 0; lane < LANES; lane++)
    symbol(1, beat.y[lane], longint'(beat.side.freq), out.y[lane], fb.y[lane], sum_amp, sum_dev);
    if (position == BLOCK_BEATS - 1) begin
      pending.push_back('{count / BLOCK_BEATS + 2,
                        limit16((sum_amp * RECIPROCAL + (64'sd1 <<< (RS - 5))) >> (RS - 4)),
                        limit16((sum_dev * RECIPROCAL + (64'sd1 <<< (RS - 1))) >> RS)});
      sum_amp = 0;
      sum_dev = 0;
    end
    count++;
    out_q.push_back(out);
    fb_q.push_back(fb);
    fb_next.push_back(fb);
    next_q.push_back('{1'b1, out});
  endfunction

  function void push_bubble();
    next_q.push_back('{1'b0, '0});
  endfunction

endclass
