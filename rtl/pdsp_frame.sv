// Superframe lock, polarization alignment, slip correction and erasure marking.
module pdsp_frame
  import pdsp_pkg::*;
#(
    parameter int LANES = 80
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  frame_cfg_t                i_cfg,
    input  logic                      i_restart,
    input  logic                      i_valid,
    input  beat_side_t                i_side,
    input  soft_sym_t     [LANES-1:0] i_x,
    input  soft_sym_t     [LANES-1:0] i_y,
    output logic                      o_valid,
    output sf_index_t                 o_index,
    output frame_sym_t    [LANES-1:0] o_x,
    output frame_sym_t    [LANES-1:0] o_y,
    output frame_status_t             o_status
);

  localparam int DELAY = frame_delay(LANES);  // alignment to output
  localparam int DELAY_W = $clog2(DELAY);
  localparam int RECORDS = 1 << $clog2(LANES * DELAY / PILOT_PERIOD + 3);
  // Symbols of the next beat kept with each line. A beat narrower than the search range
  // limits the moves, as in the slip decisions.
  localparam int SHIFT = (LANES < FRAME_SHIFT_MAX) ? LANES : FRAME_SHIFT_MAX;

  typedef struct packed {
    sf_index_t next_index;  // index of the beat written after this one
    frame_held_t [1:0][LANES-1:0] sym;
    frame_held_t [1:0][SHIFT-1:0] head;  // first symbols of the next aligned beat
  } line_t;

  // INPUT AND ALIGNMENT
  logic [1:0][LANES-1:0][1:0] raw_dec;
  sf_index_t raw_pos;
  logic [1:0] cdc_apply;
  frame_shift_t cdc_shift;
  logic cdc_restart;
  soft_sym_t [1:0][LANES-1:0] aligned_sym;
  logic [1:0][LANES-1:0] aligned_mark;
  logic [1:0][LANES-1:0] aligned_moved;
  sf_index_t aligned_index;
  sf_index_t [1:0] switch_index;
  frame_shift_t [1:0] switch_shift;
  line_t line_in, line_out;
  logic line_write;
  logic [DELAY_W-1:0] line_addr;
  logic [DELAY_W-1:0] wr_addr;
  logic [DELAY_W-1:0] rd_addr;
  logic locked;
  logic header_ok;
  logic swapped;
  frame_delay_t [1:0] delay;
  logic [1:0] move;
  logic [1:0] move_taken;
  frame_shift_t [1:0] move_shift;
  logic [1:0][4:0] skew;
  sf_index_t align_index;
  logic lock_found, lock_lost, pol_same;

  pdsp_frame_align #(
      .LANES(LANES)
  ) u_align (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_side        (i_side),
      .i_x           (i_x),
      .i_y           (i_y),
      .i_swapped     (swapped),
      .i_delay       (delay),
      .i_move        (move),
      .i_move_taken  (move_taken),
      .i_move_shift  (move_shift),
      .i_index       (align_index),
      .i_line_addr   (wr_addr),
      .o_raw_dec     (raw_dec),
      .o_raw_pos     (raw_pos),
      .o_cdc_apply   (cdc_apply),
      .o_cdc_shift   (cdc_shift),
      .o_cdc_restart (cdc_restart),
      .o_sym         (aligned_sym),
      .o_mark        (aligned_mark),
      .o_moved       (aligned_moved),
      .o_index       (aligned_index),
      .o_switch_index(switch_index),
      .o_switch_shift(switch_shift),
      .o_line_write  (line_write),
      .o_line_addr   (line_addr),
      .o_line_index  (line_in.next_index),
      .o_line_sym    (line_in.sym),
      .o_line_head   (line_in.head)
  );


  // HEADER CORRELATION
  logic [1:0] hit;
  sf_index_t [1:0] hit_pos;
  logic [1:0] hit_pol;

  for (genvar p = 0; p < 2; p++) begin : g_corr
    pdsp_frame_corr #(
        .LANES(LANES)
    ) u_corr (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_step  (i_valid),
        .i_dec   (raw_dec[p]),
        .i_pos   (raw_pos),
        .i_thresh(i_cfg.hdr_thresh),
        .o_hit   (hit[p]),
        .o_pos   (hit_pos[p]),
        .o_pol   (hit_pol[p])
    );
  end

  // LOCK
  pdsp_frame_lock #(
      .LANES(LANES)
  ) u_lock (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_miss_limit(i_cfg.miss_limit),
      .i_restart   (i_restart || cdc_restart),
      .i_step      (i_valid),
      .i_pos       (raw_pos - sf_index_t'(3 * LANES)),
      .i_hit       (hit),
      .i_hit_pos   (hit_pos),
      .i_hit_pol   (hit_pol),
      .i_move      (move),
      .i_shift     (move_shift),
      .i_cdc_apply (cdc_apply),
      .i_cdc_shift (cdc_shift),
      .o_move_taken(move_taken),
      .o_locked    (locked),
      .o_header_ok (header_ok),
      .o_swapped   (swapped),
      .o_delay     (delay),
      .o_skew      (skew),
      .o_index     (align_index),
      .o_lock_found(lock_found),
      .o_lock_lost (lock_lost),
      .o_pol_same  (pol_same)
  );

  // SLIP DECISIONS
  sf_index_t out_next;  // s of lane 0 in the next output beat
  logic [1:0][LANES-1:0][1:0] rot;
  logic [1:0][LANES-1:0] slip_erase;
  logic [1:0][LANES-1:0] current;
  logic [1:0][1:0] rotation;
  logic [1:0][1:0] slip, erased;
  logic [1:0] header_agree;
  logic [1:0] realign;
  sf_index_t [1:0] realign_from;
  logic [1:0] realign_room;

  for (genvar k = 0; k < 2; k++) begin : g_slip
    logic [LANES-1:0][1:0] dec;
    rel_t [LANES-1:0] rel;
    logic [LANES-1:0] jump;
    logic [LANES-1:0] mark;
    logic [LANES-1:0] move_mark;

    for (genvar i = 0; i < LANES; i++) begin : g_lane
      assign dec[i] = aligned_sym[k][i].dec;
      assign rel[i] = aligned_sym[k][i].rel;
      assign jump[i] = aligned_sym[k][i].jump;
      assign mark[i] = aligned_mark[0][i] || aligned_mark[1][i];
      assign move_mark[i] = aligned_moved[k][i];
    end

    pdsp_frame_slip #(
        .LANES  (LANES),
        .SEED   ((k == 0) ? SEED_X : SEED_Y),
        .RECORDS(RECORDS)
    ) u_slip (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_rel_thresh  (i_cfg.rel_thresh),
        .i_loc_margin  (i_cfg.loc_margin),
        .i_erase_half  (i_cfg.erase_half),
        .i_step        (i_valid),
        .i_index       (aligned_index),
        .i_dec         (dec),
        .i_rel         (rel),
        .i_jump        (jump),
        .i_mark        (mark),
        .i_move_mark   (move_mark),
        .i_taken       (move_taken[k]),
        .i_realign_room(realign_room[k]),
        .i_out_index   (out_next),
        .o_rot         (rot[k]),
        .o_erase       (slip_erase[k]),
        .o_current     (current[k]),
        .o_rotation    (rotation[k]),
        .o_slip        (slip[k]),
        .o_erased      (erased[k]),
        .o_move        (move[k]),
        .o_shift       (move_shift[k]),
        .o_header_agree(header_agree[k]),
        .o_realign     (realign[k]),
        .o_realign_from(realign_from[k])
    );
  end

  // DELAY LINE
  // The write enable comes from a register of pdsp_frame_align, which holds an unknown
  // value until the first clock edge in reset, so reset also gates it here.
  logic reach_count;

  pdsp_ram_1r1w #(
      .WIDTH($bits(line_t)),
      .DEPTH(DELAY)
  ) u_delay (
      .i_clk    (i_clk),
      .i_wr_en  (line_write && i_rst_n),
      .i_wr_addr(line_addr),
      .i_wr_data(line_in),
      .i_rd_en  (i_valid && i_rst_n),
      .i_rd_addr(rd_addr),
      .o_rd_data(line_out)
  );

  // OUTPUT
  pdsp_frame_out #(
      .LANES(LANES)
  ) u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (i_valid),
      .i_locked       (locked),
      .i_header_ok    (header_ok),
      .i_header_agree (header_agree),
      .i_mark         (aligned_mark),
      .i_aligned_index(aligned_index),
      .i_switch_index (switch_index),
      .i_switch_shift (switch_shift),
      .i_realign      (realign),
      .i_realign_from (realign_from),
      .i_rot          (rot),
      .i_erase        (slip_erase),
      .i_current      (current),
      .i_line_index   (line_out.next_index),
      .i_line_sym     (line_out.sym),
      .i_line_head    (line_out.head),
      .o_wr_addr      (wr_addr),
      .o_rd_addr      (rd_addr),
      .o_out_next     (out_next),
      .o_realign_room (realign_room),
      .o_reach_count  (reach_count),
      .o_valid        (o_valid),
      .o_index        (o_index),
      .o_x            (o_x),
      .o_y            (o_y)
  );


  // STATUS
  always_comb begin
    o_status = '0;
    o_status.lock = locked;
    o_status.lock_found = lock_found;
    o_status.lock_lost = lock_lost;
    o_status.swapped = swapped;
    o_status.pol_same = pol_same;
    o_status.slip = slip;
    for (int k = 0; k < 2; k++) o_status.erased[k] = erased[k] + 2'(reach_count);
    o_status.rotation = rotation;
    o_status.skew = skew;
  end

endmodule
