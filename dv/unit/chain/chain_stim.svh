// Equalizer-like beats: framed QPSK with carrier offset, phase noise, noise and slips.
class chain_stim #(
    int LANES = 16
);
  typedef eq_sample_t [LANES-1:0] lane_t;

  // SCENARIO KNOBS
  real if_rs;  // carrier offset, cycles per symbol
  real linewidth_rs;  // laser linewidth times symbol period
  real snr_db;
  real amplitude;  // per component of a noiseless symbol
  real bubble_rate;  // chance of a bubble before a beat
  int unsigned sf_start;  // superframe index of the first symbol
  real y_phase;  // static phase of Y against X, radians
  longint unsigned step_at;  // symbol where the offset changes
  real step_if_rs;
  longint unsigned slip_at[$];  // symbols where the carrier jumps by slip_quadrants
  int slip_quadrants[$];
  longint unsigned turn_at[$];  // symbols where the carrier turns by turn_rad
  real turn_rad[$];
  longint unsigned error_at[$];  // single symbols of both polarizations turned by 90 degrees
  bit swap;  // transmit X leaves on output Y
  int skew;  // symbols by which output Y lags output X
  longint unsigned dark_from;  // symbols of LOS, noise only
  longint unsigned dark_to;
  longint unsigned shift_at[$];  // symbols where the stream moves in time by shift_by
  int shift_by[$];  // positive skips transmitted symbols, negative repeats them
  longint corrupt_sf;  // superframe whose header is sent as random symbols, -1 for none

  // STATE
  longint unsigned count;  // symbols sent per polarization
  longint shift;  // transmit position minus count
  longint unsigned last_position;  // highest transmit position sent
  bit record;
  logic [1:0] sent_x[longint unsigned];  // bits of X by transmit position, when recording
  logic [1:0] sent_y[longint unsigned];
  logic [1:0] bits_x[SF_LEN];  // bits by transmit position modulo a superframe
  logic [1:0] bits_y[SF_LEN];
  bit clear_x[SF_LEN];  // noise left the symbol well inside its quadrant, by position
  bit clear_y[SF_LEN];
  real clear_deg;  // least angle from a quadrant boundary that counts as clear
  longint unsigned drawn[2];  // transmit positions drawn per polarization
  real phase;  // carrier phase at the next symbol, radians
  bit [63:0] rng;
  logic [LFSR_W-1:0] lfsr_x;
  logic [LFSR_W-1:0] lfsr_y;
  int unsigned sf_count;
  eq_sample_t late_x[$];
  eq_sample_t late_y[$];

  function new(longint unsigned seed);
    if_rs = 0.0;
    linewidth_rs = 0.0;
    snr_db = 30.0;
    amplitude = 600.0;
    bubble_rate = 0.0;
    sf_start = 0;
    y_phase = 0.3;
    step_at = '1;
    step_if_rs = 0.0;
    swap = 1'b0;
    skew = 0;
    dark_from = '1;
    dark_to = '1;
    corrupt_sf = -1;
    clear_deg = 30.0;
    count = 0;
    shift = 0;
    drawn = '{0, 0};
    record = 1'b0;
    phase = 0.0;
    rng = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    if (rng == 0) rng = 1;
    sf_count = 0;
  endfunction

  // RANDOM NUMBERS
  function bit [63:0] next_u64();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
  endfunction

  function real uniform();
    bit [63:0] r;
    r = next_u64();
    return (real'(r[63:11]) + 0.5) / 9007199254740992.0;
  endfunction

  function real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * 3.14159265358979 * uniform());
  endfunction

  function bit coin(real p);
    return uniform() < p;
  endfunction

  // FRAME
  function automatic logic [1:0] next_bits(int unsigned s, bit pol_y);
    logic [1:0] bits;
    if (s == 0) begin
      if (pol_y) lfsr_y = SEED_Y;
      else lfsr_x = SEED_X;
    end
    if (sym_class(sf_index_t'(s)) == SYM_PAYLOAD) begin
      bits = 2'(next_u64());
    end else if (pol_y) begin
      bits   = lfsr_symbol(lfsr_y);
      lfsr_y = lfsr_advance(lfsr_y);
    end else begin
      bits   = lfsr_symbol(lfsr_x);
      lfsr_x = lfsr_advance(lfsr_x);
    end
    return bits;
  endfunction

  // TRANSMITTER
  // The bits of each position are drawn once, in order, so that a stream moving back
  // in time repeats what was sent.
  function automatic logic [1:0] transmitted(bit pol_y, longint unsigned position);
    logic [1:0] bits;
    longint unsigned t;
    int unsigned s;
    while (drawn[pol_y] <= position) begin
      t = drawn[pol_y];
      s = int'((sf_start + t) % SF_LEN);
      bits = next_bits(s, pol_y);
      if (s < HDR_LEN && longint'((sf_start + t) / SF_LEN) == corrupt_sf) bits = 2'(next_u64());
      if (pol_y) bits_y[t%SF_LEN] = bits;
      else bits_x[t%SF_LEN] = bits;
      if (record) begin
        if (pol_y) sent_y[t] = bits;
        else sent_x[t] = bits;
      end
      drawn[pol_y]++;
    end
    return pol_y ? bits_y[position%SF_LEN] : bits_x[position%SF_LEN];
  endfunction

  // Whether the bits of a position are still held
  function automatic bit held(longint unsigned position);
    return position < drawn[0] && position < drawn[1] && position + SF_LEN > drawn[0] &&
        position + SF_LEN > drawn[1];
  endfunction

  function automatic logic [1:0] bits_at(bit pol_y, longint unsigned position);
    return pol_y ? bits_y[position%SF_LEN] : bits_x[position%SF_LEN];
  endfunction

  function automatic bit clear_at(bit pol_y, longint unsigned position);
    return pol_y ? clear_y[position%SF_LEN] : clear_x[position%SF_LEN];
  endfunction

  // Whether a received symbol, turned back by the true carrier phase, lies in the
  // quadrant of its bits and at least clear_deg from both axes
  function automatic bit is_clear(eq_sample_t sample, logic [1:0] bits, real carrier);
    real c, s, re, im, low, high;
    c  = $cos(carrier);
    s  = $sin(carrier);
    re = real'(sample.re) * c + real'(sample.im) * s;
    im = real'(sample.im) * c - real'(sample.re) * s;
    if ((re < 0.0) != bits[0] || (im < 0.0) != bits[1]) return 1'b0;
    low  = re < 0.0 ? -re : re;
    high = im < 0.0 ? -im : im;
    if (low > high) begin
      c = low;
      low = high;
      high = c;
    end
    return low >= high * $tan(clear_deg * 3.14159265358979 / 180.0) && high > 0.0;
  endfunction

  // Transmit position of the symbol sent at a count
  function automatic longint unsigned position_at(longint unsigned at);
    longint moved;
    moved = 0;
    foreach (shift_at[i]) if (shift_at[i] <= at) moved += shift_by[i];
    return longint'(at) + moved;
  endfunction

  function automatic logic signed [EQ_W-1:0] quantize(real v);
    real r;
    int  q;
    r = v < 0.0 ? v - 0.5 : v + 0.5;
    q = int'($rtoi(r));
    if (q > (1 << (EQ_W - 1)) - 1) q = (1 << (EQ_W - 1)) - 1;
    if (q < -(1 << (EQ_W - 1))) q = -(1 << (EQ_W - 1));
    return EQ_W'(q);
  endfunction

  function automatic eq_sample_t symbol(logic [1:0] bits, real carrier, real sigma, real scale);
    real i, q, c, s;
    eq_sample_t out;
    i = bits[0] ? -scale : scale;
    q = bits[1] ? -scale : scale;
    c = $cos(carrier);
    s = $sin(carrier);
    out.re = quantize(i * c - q * s + sigma * gauss());
    out.im = quantize(i * s + q * c + sigma * gauss());
    return out;
  endfunction

  // BEAT
  function void next_beat(output lane_t x, output lane_t y);
    real sigma, offset, tau, scale, turn;
    longint unsigned position;
    bit repeated;  // a position sent again after the stream moved back
    logic [1:0] bits;
    eq_sample_t tx_x, tx_y;
    tau   = 2.0 * 3.14159265358979;
    sigma = snr_db >= 200.0 ? 0.0 : amplitude * $pow(10.0, -snr_db / 20.0);
    for (int lane = 0; lane < LANES; lane++) begin
      foreach (shift_at[i]) if (shift_at[i] == count) shift += shift_by[i];
      position = longint'(count) + shift;
      repeated = count != 0 && position <= last_position;
      foreach (slip_at[i]) if (slip_at[i] == count) phase += slip_quadrants[i] * tau / 4.0;
      foreach (turn_at[i]) if (turn_at[i] == count) phase += turn_rad[i];
      turn = 0.0;
      foreach (error_at[i]) if (error_at[i] == count) turn = tau / 4.0;
      scale = count >= dark_from && count < dark_to ? 0.0 : amplitude;
      bits = transmitted(1'b0, position);
      tx_x = symbol(bits, phase + turn, sigma, scale);
      clear_x[position%SF_LEN] = is_clear(tx_x, bits, phase) && scale > 0.0 && !repeated;
      bits = transmitted(1'b1, position);
      tx_y = symbol(bits, phase + y_phase + turn, sigma, scale);
      clear_y[position%SF_LEN] = is_clear(tx_y, bits, phase + y_phase) && scale > 0.0 && !repeated;
      if (count == 0 || position > last_position) last_position = position;

      // skew and swap after the channel
      late_x.push_back(swap ? tx_y : tx_x);
      late_y.push_back(swap ? tx_x : tx_y);
      x[lane] = skew < 0 && late_x.size() <= -skew ? '0 : late_x[0];
      y[lane] = skew > 0 && late_y.size() <= skew ? '0 : late_y[0];
      if (late_x.size() > (skew < 0 ? -skew : 0)) void'(late_x.pop_front());
      if (late_y.size() > (skew > 0 ? skew : 0)) void'(late_y.pop_front());

      offset = count >= step_at ? step_if_rs : if_rs;
      phase += tau * offset;
      if (linewidth_rs > 0.0) phase += $sqrt(tau * linewidth_rs) * gauss();
      if (phase > tau) phase -= tau;
      if (phase < 0.0) phase += tau;
      count++;
    end
  endfunction

endclass
