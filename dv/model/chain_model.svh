class chain_model #(
    int LANES = 16,
    int DEPTH = 72
);
  typedef foe_model#(LANES)::beat_t foe_beat_t;
  typedef cpe_model#(LANES)::beat_t cpe_beat_t;
  typedef unwrap_model#(LANES)::beat_t unwrap_beat_t;
  typedef unwrap_model#(LANES)::fb_t fb_beat_t;
  typedef frame_model#(LANES)::beat_t frame_beat_t;
  typedef frame_model#(LANES)::counts_t frame_counts_t;
  typedef egress_model#(LANES, DEPTH)::beat_t stream_beat_t;

  foe_model #(LANES) foe;
  cpe_model #(LANES) cpe;
  unwrap_model #(LANES) unwrap;
  frame_model #(LANES) frame;
  egress_model #(LANES, DEPTH) egress;
  bit linked;  // 0 when every unit is fed from outside

  // Each record is copied to a variable of its own type first, because Verilator
  // passes a member of a wider packed struct to a constructor with its upper bits.
  function new(cfg_t cfg);
    foe_cfg_t foe_cfg;
    unwrap_cfg_t unwrap_cfg;
    frame_cfg_t frame_cfg;
    egress_cfg_t egress_cfg;
    foe_cfg = cfg.foe;
    unwrap_cfg = cfg.unwrap;
    frame_cfg = cfg.frame;
    egress_cfg = cfg.egress;
    foe = new(foe_cfg);
    cpe = new();
    unwrap = new(unwrap_cfg);
    frame = new(frame_cfg);
    egress = new(egress_cfg);
    linked = 1'b1;
  endfunction

  function void reset();
    foe.reset();
    cpe.reset();
    unwrap.reset();
    frame.reset();
    egress.reset();
  endfunction

  // INPUT
  function void push_beat(tag_t tag, eq_sample_t [LANES-1:0] x, eq_sample_t [LANES-1:0] y,
                          move_t move = '0);
    foe.push_beat(tag, x, y, move);
    forward();
  endfunction

  function void push_bubble();
    foe.push_bubble();
    forward();
  endfunction

  // Hand every new beat and bubble on, in order.
  function void forward();
    if (!linked) begin
      foe.next_q.delete();
      cpe.next_q.delete();
      unwrap.next_q.delete();
      unwrap.fb_next.delete();
      frame.next_q.delete();
      return;
    end
    while (foe.next_q.size() != 0) begin
      foe_model #(LANES)::item_t item = foe.next_q.pop_front();
      if (item.valid) cpe.push_beat(item.beat);
      else cpe.push_bubble();
    end
    while (cpe.next_q.size() != 0) begin
      cpe_model #(LANES)::item_t item = cpe.next_q.pop_front();
      if (item.valid) unwrap.push_beat(item.beat);
      else unwrap.push_bubble();
    end
    while (unwrap.fb_next.size() != 0) begin
      fb_beat_t fb = unwrap.fb_next.pop_front();
      foe.push_fb(fb.x, fb.y);
    end
    while (unwrap.next_q.size() != 0) begin
      unwrap_model #(LANES)::item_t item = unwrap.next_q.pop_front();
      if (item.valid) frame.push_beat(item.beat);
      else frame.push_bubble();
    end
    while (frame.next_q.size() != 0) begin
      frame_model #(LANES)::item_t item = frame.next_q.pop_front();
      if (item.valid) egress.push_beat(item.beat);
      else egress.push_bubble();
    end
  endfunction

  // OUTPUT
  function bit stream_ready();
    return egress.out_q.size() != 0;
  endfunction

  function stream_beat_t pop_stream();
    return egress.out_q.pop_front();
  endfunction

endclass
