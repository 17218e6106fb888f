// APB access kinds of pdsp_csr with their errors.
module pdsp_csr_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       access,
    input logic       i_pwrite,
    input logic [3:0] i_pstrb,
    input logic       o_pslverr,
    input logic       commit,
    input logic       dp_reset
);

  covergroup cg_access @(posedge i_clk iff (i_rst_n && access));
    cp_kind: coverpoint i_pwrite {bins read = {0}; bins write = {1};}
    cp_error: coverpoint o_pslverr {bins okay = {0}; bins error = {1};}
    cp_strobe: coverpoint i_pstrb iff (i_pwrite) {
      bins full = {4'hF};
      bins partial = {[4'h1 : 4'hE]};
      bins none = {4'h0};
    }
    cx_kind_error: cross cp_kind, cp_error;
  endgroup

  covergroup cg_control @(posedge i_clk iff i_rst_n);
    cp_commit: coverpoint commit {bins seen = {1};}
    cp_dp_reset: coverpoint dp_reset {bins seen = {1};}
  endgroup

  cg_access access_kind = new;
  cg_control control = new;

endmodule
