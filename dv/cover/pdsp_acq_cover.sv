// Stage transitions, watchdogs and escalations of pdsp_acq.
module pdsp_acq_cover
  import pdsp_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [2:0] stage,
    input logic       los_wait,
    input logic       watchdog_event,
    input logic [1:0] cma_expired,
    input logic [1:0] frame_expired
);

  logic [2:0] stage_r;
  logic [1:0] cma_expired_r;
  logic [1:0] frame_expired_r;

  always_ff @(posedge i_clk) begin
    stage_r <= stage;
    cma_expired_r <= cma_expired;
    frame_expired_r <= frame_expired;
  end

  covergroup cg_transition @(posedge i_clk iff (i_rst_n && stage != stage_r));
    cp_step: coverpoint {stage_r, stage} {
      bins scan_timing = {{3'(STAGE_SCAN), 3'(STAGE_TIMING)}};
      bins timing_cma = {{3'(STAGE_TIMING), 3'(STAGE_CMA)}};
      bins cma_freq = {{3'(STAGE_CMA), 3'(STAGE_FREQ)}};
      bins freq_dd = {{3'(STAGE_FREQ), 3'(STAGE_DD)}};
      bins dd_frame = {{3'(STAGE_DD), 3'(STAGE_FRAME)}};
      bins frame_track = {{3'(STAGE_FRAME), 3'(STAGE_TRACK)}};
      bins cma_scan = {{3'(STAGE_CMA), 3'(STAGE_SCAN)}};
      bins dd_cma = {{3'(STAGE_DD), 3'(STAGE_CMA)}};
      bins track_cma = {{3'(STAGE_TRACK), 3'(STAGE_CMA)}};
      bins track_frame = {{3'(STAGE_TRACK), 3'(STAGE_FRAME)}};
      bins track_scan = {{3'(STAGE_TRACK), 3'(STAGE_SCAN)}};
    }
  endgroup

  covergroup cg_watchdog @(posedge i_clk iff (i_rst_n && watchdog_event));
    cp_stage: coverpoint stage_r {
      bins scan = {STAGE_SCAN};
      bins timing = {STAGE_TIMING};
      bins cma = {STAGE_CMA};
      bins freq = {STAGE_FREQ};
      bins dd = {STAGE_DD};
      bins frame = {STAGE_FRAME};
    }
  endgroup

  // The second expiry of the CMA or frame watchdog escalates, to the scan or to foe.
  covergroup cg_escalation @(posedge i_clk iff i_rst_n);
    cp_cma: coverpoint {cma_expired_r, cma_expired} {bins to_scan = {4'b0100};}
    cp_frame: coverpoint {frame_expired_r, frame_expired} {bins to_foe = {4'b0100};}
    cp_los: coverpoint los_wait {bins waiting = {1};}
  endgroup

  cg_transition transition = new;
  cg_watchdog watchdog = new;
  cg_escalation escalation = new;

endmodule
