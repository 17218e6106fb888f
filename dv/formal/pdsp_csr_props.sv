// Shadowed configuration of pdsp_csr reaches the units whole, in one clock, bound into the unit.
module pdsp_csr_props
  import pdsp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic commit_r,
    input cfg_t shadow_r,
    input cfg_t o_cfg
);

  logic past_valid_r;
  logic past_commit_r;
  cfg_t past_shadow_r;
  cfg_t past_cfg_r;

  always_ff @(posedge i_clk) begin
    past_valid_r  <= i_rst_n;
    past_commit_r <= commit_r;
    past_shadow_r <= shadow_r;
    past_cfg_r    <= o_cfg;
  end

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && past_valid_r) begin
      assert (past_commit_r || o_cfg == past_cfg_r);
      assert (!past_commit_r || o_cfg == past_shadow_r);
    end
  end
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  p_cfg_held_between_commits :
  assert property (past_valid_r && !past_commit_r |-> o_cfg == past_cfg_r);
  p_cfg_commits_whole :
  assert property (past_valid_r && past_commit_r |-> o_cfg == past_shadow_r);
`endif

endmodule
