class cpe_model #(
    int LANES = 16
);
  typedef foe_model#(LANES)::beat_t in_t;

  typedef struct packed {
    beat_side_t side;
    cpe_sym_t [LANES-1:0] x;
    cpe_sym_t [LANES-1:0] y;
  } beat_t;

  typedef struct packed {
    logic  valid;
    beat_t beat;
  } item_t;

  localparam int HALF = 5;
  localparam int LOOKAHEAD = (HALF + LANES - 1) / LANES;
  localparam int WEIGHTS[2*HALF+1] = '{1, 1, 2, 3, 4, 8, 4, 3, 2, 1, 1};

  in_t held[$];
  int history[2][$];  // angles from HALF symbols before the oldest held beat

  beat_t out_q[$];
  item_t next_q[$];

  function new();
    reset();
  endfunction

  function void reset();
    held.delete();
    for (int pol = 0; pol < 2; pol++) begin
      history[pol].delete();
      repeat (HALF) history[pol].push_back(0);
    end
    out_q.delete();
    next_q.delete();
  endfunction

  function automatic int unsigned estimate(int pol, int lane, longint w);
    longint sum_c, sum_s, correction;
    int c, s, u;
    polar_result_t polar;
    sum_c = 0;
    sum_s = 0;
    for (int d = -HALF; d <= HALF; d++) begin
      correction = (w * d + 32) >>> 6;
      u = int'(modulo(longint'(history[pol][HALF+lane+d]) - correction, 256));
      cos_sin(4 * u, c, s);
      sum_c += WEIGHTS[d+HALF] * c;
      sum_s += WEIGHTS[d+HALF] * s;
    end
    polar = cordic_vector(-sum_c, -sum_s, 14);
    return ((polar.z + 32) >> 6) % 256;
  endfunction

  function void release_oldest();
    in_t   beat;
    beat_t out;
    beat = held.pop_front();
    out.side = beat.side;
    for (int lane = 0; lane < LANES; lane++) begin
      out.x[lane].psi = beat.x[lane].psi;
      out.x[lane].mag = beat.x[lane].mag;
      out.x[lane].phi = qangle_t'(estimate(0, lane, longint'(beat.side.freq)));
      out.y[lane].psi = beat.y[lane].psi;
      out.y[lane].mag = beat.y[lane].mag;
      out.y[lane].phi = qangle_t'(estimate(1, lane, longint'(beat.side.freq)));
    end
    for (int pol = 0; pol < 2; pol++) repeat (LANES) void'(history[pol].pop_front());
    out_q.push_back(out);
    next_q.push_back('{1'b1, out});
  endfunction

  function void push_beat(in_t beat);
    held.push_back(beat);
    for (int lane = 0; lane < LANES; lane++) begin
      history[0].push_back(int'(beat.x[lane].psi));
      history[1].push_back(int'(beat.y[lane].psi));
    end
    if (held.size() > LOOKAHEAD) release_oldest();
    else next_q.push_back('{1'b0, '0});
  endfunction

  function void push_bubble();
    next_q.push_back('{1'b0, '0});
  endfunction

endclass
