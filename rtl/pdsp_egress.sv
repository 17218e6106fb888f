// Payload selection, LLR quantization, beat packing, elastic buffer and AXI4-Stream to the FEC.
module pdsp_egress
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter int DEPTH = 80
) (
    input logic i_clk,
    input logic i_rst_n,

    // datapath reset handshake
    input  logic i_dp_rst_req,
    output logic o_dp_rst_done,

    input egress_cfg_t i_cfg,

    // from frame
    input logic                   i_valid,
    input sf_index_t              i_index,
    input frame_sym_t [LANES-1:0] i_x,
    input frame_sym_t [LANES-1:0] i_y,

    // truncation record
    input  logic i_trunc_pending,
    output logic o_trunc_taken,

    // AXI4-Stream
    output logic                        o_tvalid,
    input  logic                        i_tready,
    output logic [  2*LANES*SLOT_W-1:0] o_tdata,
    output logic [2*LANES*SLOT_W/8-1:0] o_tkeep,
    output logic                        o_tlast,
    output logic [                 1:0] o_tuser,

    output egress_status_t o_status
);

  localparam int SYM_W = 2 * OLLR_W + 1;  // erase, LLR of bit 1, LLR of bit 0
  localparam int PAIR_W = 2 * SYM_W;  // Y symbol, X symbol
  localparam int COUNT_W = $clog2(LANES + 1);
  localparam int FILL_W = $clog2(2 * LANES + 1);
  localparam int SHIFT_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int OCC_W = $clog2(DEPTH + 1);
  localparam int SF_COUNT_W = $clog2(PAYLOAD_PER_SF + 1);
  localparam int LAST_PAYLOAD = SF_LEN - 2;
  localparam int LLR_MAX = (1 << (OLLR_W - 1)) - 1;

  // Buffer word: first, truncated, last, symbol count, Y slots, X slots
  localparam int WORD_W = 3 + COUNT_W + 2 * LANES * SYM_W;

  typedef struct packed {
    logic first;
    logic trunc;
    logic last;
    logic [COUNT_W-1:0] count;
    logic [LANES-1:0][SYM_W-1:0] y;
    logic [LANES-1:0][SYM_W-1:0] x;
  } beat_word_t;

  // LLR QUANTIZATION
  function automatic logic [SYM_W-1:0] quantize(input llr_t llr0, input llr_t llr1,
                                                input logic erase, input logic [2:0] shift);
    logic [LLR_W:0] magnitude;
    logic [LLR_W:0] rounded;
    logic [OLLR_W-1:0] q0, q1;
    logic [OLLR_W-2:0] level;
    logic [ SYM_W-1:0] symbol;

    magnitude = llr0[LLR_W-1] ? (LLR_W + 1)'(-llr0) : (LLR_W + 1)'(llr0);
    rounded = (magnitude + ((LLR_W + 1)'(1) << shift >> 1)) >> shift;
    level = (rounded > (LLR_W + 1)'(LLR_MAX)) ? (OLLR_W - 1)'(LLR_MAX) : rounded[OLLR_W-2:0];
    q0 = llr0[LLR_W-1] ? -{1'b0, level} : {1'b0, level};

    magnitude = llr1[LLR_W-1] ? (LLR_W + 1)'(-llr1) : (LLR_W + 1)'(llr1);
    rounded = (magnitude + ((LLR_W + 1)'(1) << shift >> 1)) >> shift;
    level = (rounded > (LLR_W + 1)'(LLR_MAX)) ? (OLLR_W - 1)'(LLR_MAX) : rounded[OLLR_W-2:0];
    q1 = llr1[LLR_W-1] ? -{1'b0, level} : {1'b0, level};

    if (erase) symbol = {1'b1, {(2 * OLLR_W) {1'b0}}};
    else symbol = {1'b0, q1, q0};
    return symbol;
  endfunction

  // RESET CONTROL
  // Egress leaves its own reset in the first clock with the request low, together with
  // the units on o_unit_rst_n.
  logic in_reset_r;
  logic dp_reset;
  logic local_rst_n;
  logic out_valid_r;

  assign dp_reset = in_reset_r && i_dp_rst_req;
  assign local_rst_n = i_rst_n && !dp_reset;
  assign o_dp_rst_done = dp_reset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_reset_r <= 1'b0;
    else in_reset_r <= i_dp_rst_req && (in_reset_r || !out_valid_r || i_tready);
  end

  // SELECTION AND QUANTIZATION
  logic [LANES-1:0] kept;
  logic [LANES-1:0] start_lane;
  logic [LANES-1:0] end_lane;
  logic [2:0] llr_shift_r;
  logic [2:0] llr_shift;
  logic [LANES-1:0][PAIR_W-1:0] pair;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      sf_index_t s;
      s = i_index + sf_index_t'(i);
      kept[i] = i_x[i].keep && sym_class(s) == SYM_PAYLOAD;
      start_lane[i] = i_x[i].keep && s == sf_index_t'(HDR_LEN);
      end_lane[i] = i_x[i].keep && s == sf_index_t'(LAST_PAYLOAD);
    end
  end

  // The shift changes only with a superframe start, whose beat holds no earlier payload.
  assign llr_shift = (i_valid && |start_lane) ? i_cfg.llr_shift : llr_shift_r;

  always_comb begin
    for (int i = 0; i < LANES; i++)
    pair[i] = {
      quantize(i_y[i].llr0, i_y[i].llr1, i_y[i].erase, llr_shift),
      quantize(i_x[i].llr0, i_x[i].llr1, i_x[i].erase, llr_shift)
    };
  end

  logic a_valid_r;
  logic a_start_r;
  logic a_end_r;
  logic [LANES-1:0] a_mask_r;
  logic [LANES-1:0][PAIR_W-1:0] a_pair_r;

  always_ff @(posedge i_clk) begin
    if (!local_rst_n) begin
      a_valid_r   <= 1'b0;
      llr_shift_r <= i_cfg.llr_shift;
    end else begin
      a_valid_r   <= i_valid && !i_dp_rst_req && |kept;
      llr_shift_r <= llr_shift;
    end
    a_start_r <= |start_lane;
    a_end_r   <= |end_lane;
    a_mask_r  <= kept;
    a_pair_r  <= pair;
  end

  // COMPACTION
  logic [LANES-1:0][PAIR_W-1:0] packed_pair;
  logic [COUNT_W-1:0] packed_count;

  pdsp_egress_compact #(
      .LANES(LANES),
      .WIDTH(PAIR_W)
  ) u_compact (
      .i_mask (a_mask_r),
      .i_data (a_pair_r),
      .o_data (packed_pair),
      .o_count(packed_count)
  );

  logic b_valid_r;
  logic b_start_r;
  logic b_end_r;
  logic [COUNT_W-1:0] b_count_r;
  logic [LANES-1:0][PAIR_W-1:0] b_pair_r;

  always_ff @(posedge i_clk) begin
    if (!local_rst_n) b_valid_r <= 1'b0;
    else b_valid_r <= a_valid_r && !i_dp_rst_req;
    b_start_r <= a_start_r;
    b_end_r   <= a_end_r;
    b_count_r <= packed_count;
    b_pair_r  <= packed_pair;
  end

  // PACKER
  logic open_r, open_nxt;  // a superframe is being taken
  logic first_r, first_nxt;  // its first beat is still to be written
  logic written_r, written_nxt;  // a beat of it has been written
  logic hold_r, hold_nxt;  // a tlast beat waits for the next clock
  logic [COUNT_W-1:0] fill_r, fill_nxt;
  logic [LANES-1:0][PAIR_W-1:0] acc_r, acc_nxt;
  logic [SF_COUNT_W-1:0] sf_symbols_r, sf_symbols_nxt;
  logic [OCC_W-1:0] occupancy_r;
  logic full;
  logic take;
  logic [COUNT_W-1:0] fill_in;
  logic [FILL_W-1:0] total;
  logic [SHIFT_W:0][2*LANES-1:0][PAIR_W-1:0] shifted;
  logic [2*LANES-1:0][PAIR_W-1:0] window;
  logic due;
  logic due_last;
  logic [COUNT_W-1:0] due_count;
  logic [LANES-1:0][PAIR_W-1:0] due_pair;
  logic wr_en;
  beat_word_t wr_word;
  logic overflow;

  assign full = occupancy_r >= OCC_W'(DEPTH - 1);
  assign take = b_valid_r && (open_r || b_start_r) && !i_dp_rst_req;
  assign fill_in = b_start_r ? '0 : fill_r;
  assign total = FILL_W'(fill_in) + FILL_W'(b_count_r);

  // Place the new symbols above the ones already held.
  for (genvar j = 0; j < 2 * LANES; j++) begin : g_shift_in
    if (j < LANES) begin : g_lower
      assign shifted[0][j] = b_pair_r[j];
    end else begin : g_upper
      assign shifted[0][j] = '0;
    end
  end

  for (genvar b = 0; b < SHIFT_W; b++) begin : g_shift
    for (genvar j = 0; j < 2 * LANES; j++) begin : g_slot
      if (j >= (1 << b)) begin : g_move
        assign shifted[b+1][j] = fill_in[b] ? shifted[b][j-(1<<b)] : shifted[b][j];
      end else begin : g_bottom
        assign shifted[b+1][j] = fill_in[b] ? '0 : shifted[b][j];
      end
    end
  end

  always_comb begin
    for (int j = 0; j < 2 * LANES; j++)
    window[j] = (j < int'(fill_in)) ? acc_r[j%LANES] : shifted[SHIFT_W][j];
  end

  always_comb begin
    open_nxt = open_r;
    first_nxt = first_r;
    written_nxt = written_r;
    hold_nxt = 1'b0;
    fill_nxt = fill_r;
    acc_nxt = acc_r;
    due = 1'b0;
    due_last = 1'b0;
    due_count = COUNT_W'(LANES);
    due_pair = window[LANES-1:0];

    if (hold_r) begin
      due = 1'b1;
      due_last = 1'b1;
      due_count = fill_r;
      due_pair = acc_r;
      fill_nxt = '0;
    end else if (take) begin
      if (b_start_r) begin
        open_nxt = 1'b1;
        first_nxt = 1'b1;
        written_nxt = 1'b0;
      end
      if (b_end_r) begin
        open_nxt = 1'b0;
        due = 1'b1;
        if (total > FILL_W'(LANES)) begin
          hold_nxt = 1'b1;
          fill_nxt = COUNT_W'(total - FILL_W'(LANES));
          acc_nxt  = window[2*LANES-1:LANES];
        end else begin
          due_last  = 1'b1;
          due_count = COUNT_W'(total);
          fill_nxt  = '0;
        end
      end else if (total >= FILL_W'(LANES)) begin
        due = 1'b1;
        fill_nxt = COUNT_W'(total - FILL_W'(LANES));
        acc_nxt = window[2*LANES-1:LANES];
      end else begin
        fill_nxt = COUNT_W'(total);
        acc_nxt  = window[LANES-1:0];
      end
    end

    // A due beat that finds the buffer full ends its superframe. A closing beat takes the
    // reserved place when part of the superframe is already in the buffer.
    overflow = due && full;
    wr_en = local_rst_n && due && (!full || written_nxt);
    wr_word.first = due && !full && first_nxt;
    wr_word.trunc = due && !full && first_nxt && i_trunc_pending;
    wr_word.last = due_last || full;
    wr_word.count = full ? '0 : due_count;
    for (int k = 0; k < LANES; k++) begin
      wr_word.x[k] = (!full && k < int'(wr_word.count)) ? due_pair[k][SYM_W-1:0] : '0;
      wr_word.y[k] = (!full && k < int'(wr_word.count)) ? due_pair[k][PAIR_W-1:SYM_W] : '0;
    end

    if (due && !full) begin
      first_nxt   = 1'b0;
      written_nxt = 1'b1;
    end
    if (overflow) begin
      open_nxt = 1'b0;
      written_nxt = 1'b0;
      hold_nxt = 1'b0;
      fill_nxt = '0;
    end
  end

  assign o_trunc_taken = wr_en && wr_word.trunc;

  // Symbols written per superframe, for the count check
  always_comb begin
    sf_symbols_nxt = sf_symbols_r;
    if (wr_en) begin
      sf_symbols_nxt = (wr_word.first ? '0 : sf_symbols_r) + SF_COUNT_W'(wr_word.count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!local_rst_n) begin
      open_r <= 1'b0;
      first_r <= 1'b0;
      written_r <= 1'b0;
      hold_r <= 1'b0;
      fill_r <= '0;
      sf_symbols_r <= '0;
    end else begin
      open_r <= open_nxt;
      first_r <= first_nxt;
      written_r <= written_nxt;
      hold_r <= hold_nxt;
      fill_r <= fill_nxt;
      sf_symbols_r <= sf_symbols_nxt;
    end
    acc_r <= acc_nxt;
  end

  // ELASTIC BUFFER
  logic rd_en;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [WORD_W-1:0] rd_data;
  beat_word_t out_word;

  assign rd_en = local_rst_n && occupancy_r != '0 && (!out_valid_r || i_tready) && !i_dp_rst_req;

  always_ff @(posedge i_clk) begin
    if (!local_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      occupancy_r <= '0;
      out_valid_r <= 1'b0;
    end else begin
      if (wr_en) wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      if (rd_en) rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      occupancy_r <= occupancy_r + OCC_W'(wr_en) - OCC_W'(rd_en);
      if (rd_en) out_valid_r <= 1'b1;
      else if (i_tready) out_valid_r <= 1'b0;
    end
  end

  pdsp_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(wr_word),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_data)
  );

  // STREAM
  // The buffer's read word is not reset, so tlast and tuser are held low while tvalid
  // is, to keep them known from reset on.
  assign out_word = rd_data;
  assign o_tvalid = out_valid_r && i_rst_n;
  assign o_tlast  = o_tvalid && out_word.last;
  assign o_tuser  = o_tvalid ? {out_word.trunc, out_word.first} : 2'b00;

  always_comb begin
    o_tdata = '0;
    o_tkeep = '0;
    for (int k = 0; k < LANES; k++) begin
      o_tdata[SLOT_W*k+:SYM_W] = out_word.x[k];
      o_tdata[SLOT_W*(LANES+k)+:SYM_W] = out_word.y[k];
      if (k < int'(out_word.count)) begin
        o_tkeep[2*k+:2] = 2'b11;
        o_tkeep[2*(LANES+k)+:2] = 2'b11;
      end
    end
  end

  // STATUS
  logic accept;
  logic stream_open_r;
  logic overflow_r;
  logic cut_r;
  logic sf_start_r;
  logic entering_reset;

  assign accept = out_valid_r && i_tready;
  assign entering_reset = i_dp_rst_req && !in_reset_r && (!out_valid_r || i_tready);

  always_ff @(posedge i_clk) begin
    if (!local_rst_n) begin
      stream_open_r <= 1'b0;
      overflow_r <= 1'b0;
      sf_start_r <= 1'b0;
    end else begin
      if (accept) stream_open_r <= !out_word.last;
      overflow_r <= overflow;
      sf_start_r <= accept && out_word.first;
    end
  end

  // The cut pulse is set on the way into the reset and is cleared by the reset itself.
  always_ff @(posedge i_clk) begin
    if (!local_rst_n) cut_r <= 1'b0;
    else
      cut_r <= entering_reset &&
          (open_r || hold_r || occupancy_r != '0 || (accept ? !out_word.last : stream_open_r));
  end

  assign o_status.overflow = overflow_r;
  assign o_status.cut = cut_r;
  assign o_status.sf_start = sf_start_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_lanes : assert (LANES >= 1 && LANES <= 80 && 320 % LANES == 0);
    a_depth : assert (DEPTH >= 2);
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // AXI4-Stream: a presented beat stays, unchanged, until accepted
  a_valid_held :
  assert property (o_tvalid && !i_tready |=> o_tvalid);
  a_data_stable :
  assert property (o_tvalid && !i_tready |=> $stable(
      o_tdata
  ) && $stable(
      o_tkeep
  ) && $stable(
      o_tlast
  ) && $stable(
      o_tuser
  ));
  a_no_valid_in_reset :
  assert property (o_dp_rst_done |-> !o_tvalid);

  // buffer
  a_no_write_when_full :
  assert property (wr_en |-> occupancy_r < OCC_W'(DEPTH));
  a_data_below_reserve :
  assert property (wr_en && wr_word.count != '0 |-> occupancy_r < OCC_W'(DEPTH - 1));
  a_no_read_when_empty :
  assert property (rd_en |-> occupancy_r != '0);

  // compaction
  // Sampled on the clock, because the compactor's shift network settles only within the cycle.
  localparam int PACK_LEVELS = (LANES > 1) ? $clog2(LANES) : 1;
  for (genvar k = 0; k < LANES; k++) begin : g_packed
    a_packed :
    assert property (u_compact.level_valid[PACK_LEVELS][k] == (k < int'(packed_count)));
  end

  // packing
  a_hold_then_nothing :
  assert property (hold_r |-> !(take && b_count_r != '0));
  a_start_when_closed :
  assert property (take && b_start_r |-> !open_r && !hold_r);
  a_keep_same :
  assert property (i_valid |-> (i_x[0].keep == i_y[0].keep));

  // every superframe written whole has the full count
  a_superframe_count :
  assert property (wr_en && wr_word.last && wr_word.count != '0 |->
      sf_symbols_nxt == SF_COUNT_W'(PAYLOAD_PER_SF));
`endif

endmodule
