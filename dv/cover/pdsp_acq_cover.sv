// Stage transitions, watchdogs and escalations of pdsp_acq.
module pdsp_acq_cover
  import pdsp_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [2:0] stage,
    input logic       los_wait,
    input logic       watchdog_event,
    input logic [1:0] frame_expired
);

  logic [2:0] stage_r;
  logic [1:0] frame_expired_r;

  always_ff @(posedge i_clk) begin
    stage_r <= stage;
    frame_expired_r <= frame_expired;
  end

  localparam int SCAN = int'(STAGE_SCAN);
  localparam int TIMING = int'(STAGE_TIMING);
  localparam int CMA = int'(STAGE_CMA);
  localparam int FREQ = int'(STAGE_FREQ);
  localparam int DD = int'(STAGE_DD);
  localparam int FRAME = int'(STAGE_FRAME);
  localparam int TRACK = int'(STAGE_TRACK);

  // A transition is sampled as 8 times the stage before plus the stage after.
  covergroup cg_transition with function sample (int step);
    cp_step: coverpoint step {
      bins scan_timing = {SCAN * 8 + TIMING};
      bins timing_cma = {TIMING * 8 + CMA};
      bins cma_freq = {CMA * 8 + FREQ};
      bins freq_dd = {FREQ * 8 + DD};
      bins dd_frame = {DD * 8 + FRAME};
      bins frame_track = {FRAME * 8 + TRACK};
      bins cma_scan = {CMA * 8 + SCAN};
      bins dd_cma = {DD * 8 + CMA};
      bins track_cma = {TRACK * 8 + CMA};
      bins track_frame = {TRACK * 8 + FRAME};
      bins track_scan = {TRACK * 8 + SCAN};
    }
  endgroup

  // The event is raised in the clock after the stage that expired.
  covergroup cg_watchdog with function sample (logic [2:0] expired);
    cp_stage: coverpoint expired {
      bins scan = {STAGE_SCAN};
      bins timing = {STAGE_TIMING};
      bins cma = {STAGE_CMA};
      bins freq = {STAGE_FREQ};
      bins dd = {STAGE_DD};
      bins frame = {STAGE_FRAME};
    }
  endgroup

  // The second expiry of the CMA or frame watchdog escalates, to the scan or to foe.
  covergroup cg_escalation with function sample (logic to_scan, logic to_foe, logic waiting);
    cp_cma: coverpoint to_scan {bins to_scan = {1};}
    cp_frame: coverpoint to_foe {bins to_foe = {1};}
    cp_los: coverpoint waiting {bins waiting = {1};}
  endgroup

  cg_transition transition = new;
  cg_watchdog watchdog = new;
  cg_escalation escalation = new;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && stage != stage_r) transition.sample(int'(stage_r) * 8 + int'(stage));
    if (i_rst_n && watchdog_event) watchdog.sample(stage_r);
    if (i_rst_n) begin
      escalation.sample(watchdog_event && stage_r == STAGE_CMA && stage == STAGE_SCAN,
                        watchdog_event && stage_r == STAGE_FRAME && frame_expired_r == 2'd1 &&
                        frame_expired == 2'd0, los_wait);
    end
  end

endmodule
