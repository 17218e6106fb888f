bind pdsp_tr_gearbox pdsp_tr_gearbox_props #(
    .LANES(LANES),
    .SWEEP(1'b1)
) u_props (
    .i_clk,
    .i_rst_n,
    .i_pick(1'b1),
    .i_lane('0),
    .i_count,
    .i_data,
    .o_valid,
    .o_data
);
