bind pdsp_csr pdsp_csr_props u_props (
    .i_clk,
    .i_rst_n,
    .commit_r,
    .shadow_r,
    .o_cfg
);
