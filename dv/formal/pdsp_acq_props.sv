// Every acquisition stage of pdsp_acq ends or raises its watchdog within a bound, bound into the unit.
module pdsp_acq_props
  import pdsp_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [19:0] watchdog,  // configured limit, zero turns the watchdogs off
    input logic [15:0] settle,
    input logic [ 2:0] stage,
    input logic [ 2:0] scan,
    input logic        los_wait,
    input logic        tracking,
    input logic        event_raised
);

  // Clocks since the stage or scan step last changed or a watchdog event was raised.
  // Waiting for the signal after LOS and tracking have no bound, and a change of the
  // limits starts the count again, as does a limit of zero, which turns the watchdogs off.
  logic [21:0] idle_r;
  logic [2:0] stage_r;
  logic [2:0] scan_r;
  logic [19:0] watchdog_r;
  logic [15:0] settle_r;
  logic progress;
  logic held;
  logic [21:0] bound;

  assign held = watchdog == watchdog_r && settle == settle_r && watchdog != '0;
  assign progress = stage != stage_r || scan != scan_r || event_raised || los_wait || tracking ||
      !held;
  assign bound = 22'(watchdog) + 22'(settle) + 22'd2;

  always_ff @(posedge i_clk) begin
    stage_r <= stage;
    scan_r <= scan;
    watchdog_r <= watchdog;
    settle_r <= settle;
    if (!i_rst_n || progress) idle_r <= '0;
    else if (idle_r != '1) idle_r <= idle_r + 22'd1;
  end

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && held) assert (idle_r <= bound);
  end
`else
  p_watchdog_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held |-> idle_r <= bound)
  else $error("stage %0d scan %0d idle for %0d clocks, watchdog %0d settle %0d", stage, scan, idle_r,
              watchdog, settle);
`endif

endmodule
