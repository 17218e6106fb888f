bind pdsp_unwrap pdsp_unwrap_cover #(
    .LANES(LANES)
) u_cover (
    .i_clk,
    .i_rst_n,
    .s1_valid_r,
    .s1_jump_r
);
