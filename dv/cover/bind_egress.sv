bind pdsp_egress pdsp_egress_cover #(
    .DEPTH(DEPTH)
) u_cover (
    .i_clk,
    .local_rst_n,
    .occupancy_r,
    .overflow,
    .wr_en
);
