class egress_model #(
    int LANES = 16,
    int DEPTH = 72
);
  typedef frame_model#(LANES)::beat_t in_t;

  typedef struct packed {
    logic [2*LANES*SLOT_W-1:0] data;
    logic [2*LANES*SLOT_W/8-1:0] keep;
    logic last;
    logic [1:0] user;
  } beat_t;

  localparam int PAYLOAD_END = SF_LEN - 2;  // last payload symbol of a superframe

  egress_cfg_t cfg;
  bit open;
  bit first;
  bit truncated;  // record to copy into tuser[1]
  int unsigned active_shift;
  int unsigned fill;
  logic [SLOT_W-1:0] slots[2][LANES];
  longint unsigned items;  // input clocks since reset, beats and bubbles

  beat_t out_q[$];
  longint unsigned write_q[$];  // input clock of each output beat plus its write delay

  function new(egress_cfg_t egress_cfg);
    cfg = egress_cfg;
    reset();
  endfunction

  function void reset();
    open = 1'b0;
    first = 1'b0;
    truncated = 1'b0;
    active_shift = cfg.llr_shift;
    fill = 0;
    items = 0;
    out_q.delete();
    write_q.delete();
  endfunction

  function automatic logic [OLLR_W-1:0] quantize(llr_t llr);
    int magnitude, rounding, q;
    magnitude = llr < 0 ? -int'(llr) : int'(llr);
    rounding = active_shift > 0 ? 1 << (active_shift - 1) : 0;
    q = (magnitude + rounding) >> active_shift;
    if (q > 15) q = 15;
    return OLLR_W'(llr < 0 ? -q : q);
  endfunction

  function automatic logic [SLOT_W-1:0] slot(frame_sym_t sym);
    logic [SLOT_W-1:0] out;
    out = '0;
    if (sym.erase) begin
      out[SLOT_ERASE_BIT] = 1'b1;
    end else begin
      out[SLOT_LLR0_LSB+:OLLR_W] = quantize(sym.llr0);
      out[SLOT_LLR1_LSB+:OLLR_W] = quantize(sym.llr1);
    end
    return out;
  endfunction

  function void emit(bit last, int delay);
    beat_t out;
    out = '0;
    for (int lane = 0; lane < int'(fill); lane++) begin
      out.data[SLOT_W*lane+:SLOT_W] = slots[0][lane];
      out.data[SLOT_W*(LANES+lane)+:SLOT_W] = slots[1][lane];
      out.keep[2*lane+:2] = 2'b11;
      out.keep[2*(LANES+lane)+:2] = 2'b11;
    end
    out.last = last;
    out.user[0] = first;
    out.user[1] = first && truncated;
    if (first) truncated = 1'b0;
    first = 1'b0;
    fill  = 0;
    out_q.push_back(out);
    write_q.push_back(items + 2 + delay);
  endfunction

  function void push_beat(in_t beat);
    int unsigned s;
    int written;
    written = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      s = (beat.index + lane) % SF_LEN;
      if (!beat.x[lane].keep) continue;
      if (s == HDR_LEN) begin
        open = 1'b1;
        first = 1'b1;
        active_shift = cfg.llr_shift;
      end
      if (!open || sym_class(sf_index_t'(s)) != SYM_PAYLOAD) continue;
      slots[0][fill] = slot(beat.x[lane]);
      slots[1][fill] = slot(beat.y[lane]);
      fill++;
      if (fill == LANES || s == PAYLOAD_END) begin
        emit(s == PAYLOAD_END, written);
        written++;
      end
      if (s == PAYLOAD_END) open = 1'b0;
    end
    items++;
  endfunction

  function void push_bubble();
    items++;
  endfunction

endclass
