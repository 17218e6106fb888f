bind pdsp_csr pdsp_csr_cover u_cover (
    .i_clk,
    .i_rst_n,
    .access,
    .i_pwrite,
    .i_pstrb,
    .o_pslverr,
    .commit  (commit_r),
    .dp_reset(o_dp_rst_req)
);
