bind pdsp_frame_slip pdsp_frame_cover u_cover (
    .i_clk,
    .i_rst_n,
    .o_slip,
    .o_erased,
    .o_move,
    .o_shift
);
