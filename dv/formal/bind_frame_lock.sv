bind pdsp_frame_lock pdsp_frame_lock_props #(
    .LANES(LANES)
) u_props (
    .i_clk,
    .i_rst_n,
    .i_step,
    .i_restart,
    .i_move_any(|i_move),
    .o_locked,
    .o_header_ok,
    .judging   (state_r != HUNT),
    .judge     ((expect_r[late_y_r] - i_pos) < sf_index_t'(LANES)),
    .miss_r
);
