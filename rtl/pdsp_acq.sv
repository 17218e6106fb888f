// Recovery sequencer: CD scan, then timing, CMA, frequency, DD and frame lock.
module pdsp_acq
  import pdsp_pkg::*;
#(
    parameter bit ENABLE_CDC = 1'b1
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  acq_cfg_t    i_cfg,
    /* verilator lint_off UNUSEDSIGNAL */  // the sequencer reads a few fields of every unit
    input  status_t     i_status,
    /* verilator lint_on UNUSEDSIGNAL */
    output acq_ctrl_t   o_ctrl,
    output acq_status_t o_status
);

  localparam int CAND_W = DISP_W + 2;
  localparam int MASK_LIMIT = 20000;  // ps/nm, the end of the specified range

  typedef enum logic [2:0] {
    SCAN_IDLE,
    SCAN_RETUNE,
    SCAN_SETTLE,
    SCAN_MEASURE,
    SCAN_NEXT,
    SCAN_DONE,
    SCAN_CARRIER   // scan skipped, settling on the bank with the carrier bin
  } scan_e;

  // STATE
  stage_e stage_r, stage_nxt;
  scan_e scan_r, scan_nxt;
  logic fine_r, fine_nxt;
  logic los_wait_r, los_wait_nxt;
  logic [19:0] watchdog_r, watchdog_nxt;
  logic [15:0] settle_r, settle_nxt;
  logic [1:0] metric_seen_r, metric_seen_nxt;
  logic signed [CAND_W-1:0] cand_r, cand_nxt;
  logic signed [CAND_W-1:0] stop_r, stop_nxt;
  logic signed [CAND_W-1:0] scan_min_r, scan_min_nxt;  // range and steps of the running scan
  logic signed [CAND_W-1:0] scan_max_r, scan_max_nxt;
  logic signed [CAND_W-1:0] coarse_step_r, coarse_step_nxt;
  logic signed [CAND_W-1:0] fine_step_r, fine_step_nxt;
  logic signed [CAND_W-1:0] best_disp_r, best_disp_nxt;
  logic [31:0] best_metric_r, best_metric_nxt;
  logic best_valid_r, best_valid_nxt;
  disp_t result_r, result_nxt;
  disp_t scan_mask_r, scan_mask_nxt;  // mask of every candidate of the running scan
  logic [1:0] cma_expired_r, cma_expired_nxt;
  logic [1:0] frame_expired_r, frame_expired_nxt;
  acq_ctrl_t ctrl_r, ctrl_nxt;
  logic [STAGE_FRAME:STAGE_TIMING]
      seen_low_r, seen_low_nxt;  // exit status low since its unit restarted
  logic watchdog_event_r, watchdog_event_nxt;
  logic restart_event_r, restart_event_nxt;
  logic carrier_ready_r, carrier_ready_nxt;  // carrier bin measured since the scan stage began
  logic carrier_wait_r, carrier_wait_nxt;

  // DERIVED
  logic skip_scan;
  logic watchdog_expired;
  logic stage_held;
  logic signed [CAND_W-1:0] scan_min;
  logic signed [CAND_W-1:0] scan_max;
  logic signed [CAND_W-1:0] coarse_step;
  logic signed [CAND_W-1:0] fine_step;
  logic scan_changed;
  logic carrier_ready;
  logic carrier_active;
  logic carrier_settled;
  logic swap_seen;
  logic cand_active;
  logic result_active;
  logic signed [CAND_W-1:0] scan_min_abs;
  logic signed [CAND_W-1:0] scan_max_abs;
  logic signed [CAND_W-1:0] range_abs;
  logic exit_status;
  logic armed;
  logic [STAGE_FRAME:STAGE_TIMING] stage_status;
  logic [STAGE_FRAME:STAGE_TIMING] restart_issued;
  logic [STAGE_FRAME:STAGE_TIMING] restart_pending;

  assign skip_scan = i_cfg.skip_scan || !ENABLE_CDC;
  assign watchdog_expired = (watchdog_r >= i_cfg.watchdog) && (i_cfg.watchdog != '0);
  assign stage_held = i_cfg.hold[stage_nxt_index(stage_r)];
  assign scan_min = CAND_W'(i_cfg.scan_min);
  assign scan_max = CAND_W'(i_cfg.scan_max);
  assign coarse_step = $signed({2'b00, i_cfg.coarse_step});
  assign fine_step = $signed({2'b00, i_cfg.fine_step});
  assign scan_changed = (scan_min != scan_min_r) || (scan_max != scan_max_r) ||
      (coarse_step != coarse_step_r) || (fine_step != fine_step_r);
  assign carrier_ready = carrier_ready_r || !ENABLE_CDC;
  assign carrier_active = i_status.cdc.active_carrier == i_status.cdc.carrier_bin;
  assign carrier_settled = !ENABLE_CDC ||
      (carrier_ready && carrier_active && scan_r == SCAN_CARRIER && settle_r == '0);
  assign cand_active = i_status.cdc.active_disp == disp_t'(cand_r) &&
      i_status.cdc.active_mask == scan_mask_r && carrier_active;
  assign result_active = i_status.cdc.active_disp == result_r &&
      i_status.cdc.active_mask == result_r && carrier_active;
  assign swap_seen = i_status.cdc.swap && cand_active;

  // SCAN MASK
  // Every candidate of a scan gets the mask of the largest dispersion in its range, so
  // that all of them keep the same part of the roll-off band and the clock-tone metric
  // peaks at the channel's dispersion. The mask stops at the end of cdc's range.
  assign scan_min_abs = (scan_min < 0) ? -scan_min : scan_min;
  assign scan_max_abs = (scan_max < 0) ? -scan_max : scan_max;
  assign range_abs = (scan_min_abs > scan_max_abs) ? scan_min_abs : scan_max_abs;

  // EXIT STATUS
  // A stage is left on its unit's status only after that status has been seen low
  // since the unit was last restarted, because a restarted unit may still report
  // the old lock for a few clocks. The restart may come from an earlier stage, such
  // as the restart of every unit when LOS clears.
  assign stage_status[STAGE_TIMING] = i_status.tr.lock;
  assign stage_status[STAGE_CMA] = i_status.eq.converged;
  assign stage_status[STAGE_FREQ] = i_status.foe.lock;
  assign stage_status[STAGE_DD] = i_status.eq.dd;
  assign stage_status[STAGE_FRAME] = i_status.frame.lock;

  always_comb begin
    unique case (stage_r)
      STAGE_TIMING, STAGE_CMA, STAGE_FREQ, STAGE_DD, STAGE_FRAME: begin
        exit_status = stage_status[stage_r];
        armed = seen_low_r[stage_r];
      end
      default: begin
        exit_status = 1'b1;
        armed = 1'b1;
      end
    endcase
  end

  function automatic int stage_nxt_index(input stage_e stage);
    return (stage == STAGE_TRACK) ? int'(STAGE_TRACK) : int'(stage) + 1;
  endfunction

  function automatic logic signed [CAND_W-1:0] clamp_disp(input logic signed [CAND_W-1:0] value);
    clamp_disp = value;
    if (value > scan_max_r) clamp_disp = scan_max_r;
    else if (value < scan_min_r) clamp_disp = scan_min_r;
  endfunction

  // SEQUENCER
  always_comb begin
    stage_nxt = stage_r;
    scan_nxt = scan_r;
    fine_nxt = fine_r;
    los_wait_nxt = los_wait_r;
    watchdog_nxt = (watchdog_r == '1) ? watchdog_r : watchdog_r + 20'd1;
    settle_nxt = settle_r;
    metric_seen_nxt = metric_seen_r;
    cand_nxt = cand_r;
    stop_nxt = stop_r;
    scan_min_nxt = scan_min_r;
    scan_max_nxt = scan_max_r;
    coarse_step_nxt = coarse_step_r;
    fine_step_nxt = fine_step_r;
    best_disp_nxt = best_disp_r;
    best_metric_nxt = best_metric_r;
    best_valid_nxt = best_valid_r;
    result_nxt = result_r;
    scan_mask_nxt = scan_mask_r;
    cma_expired_nxt = cma_expired_r;
    frame_expired_nxt = frame_expired_r;
    watchdog_event_nxt = 1'b0;
    restart_event_nxt = 1'b0;

    ctrl_nxt = ctrl_r;
    ctrl_nxt.tr_restart = 1'b0;
    ctrl_nxt.eq_restart = 1'b0;
    ctrl_nxt.foe_restart = 1'b0;
    ctrl_nxt.frame_restart = 1'b0;
    ctrl_nxt.carrier_start = 1'b0;
    carrier_ready_nxt = carrier_ready_r;
    carrier_wait_nxt = carrier_wait_r;

    if (los_wait_r) begin
      // Hold everything until the signal returns, then start over from the scan
      watchdog_nxt = '0;
      if (!i_status.ingress.los) begin
        los_wait_nxt = 1'b0;
        stage_nxt = STAGE_SCAN;
        scan_nxt = SCAN_IDLE;
        ctrl_nxt.tr_restart = 1'b1;
        ctrl_nxt.eq_restart = 1'b1;
        ctrl_nxt.foe_restart = 1'b1;
        ctrl_nxt.frame_restart = 1'b1;
        restart_event_nxt = 1'b1;
      end
    end else if (i_status.ingress.los) begin
      // Restart the frame search at once so frame drops lock and erases the rest
      // of the superframe, rather than delivering noise until headers are missed.
      los_wait_nxt = 1'b1;
      ctrl_nxt.frame_restart = 1'b1;
      restart_event_nxt = 1'b1;
      ctrl_nxt.tr_hold = 1'b1;
      ctrl_nxt.eq_freeze = 1'b1;
      ctrl_nxt.eq_dd = 1'b0;
      cma_expired_nxt = '0;
      frame_expired_nxt = '0;
    end else begin
      unique case (stage_r)
        STAGE_SCAN: begin
          ctrl_nxt.tr_hold = 1'b1;
          ctrl_nxt.eq_freeze = 1'b1;
          ctrl_nxt.eq_dd = 1'b0;

          // Carrier bin first, so that its delay step lands before timing acquisition
          if (!carrier_ready) begin
            if (!carrier_wait_r) begin
              ctrl_nxt.carrier_start = 1'b1;
              carrier_wait_nxt = 1'b1;
            end else if (i_status.cdc.carrier_done && !ctrl_r.carrier_start) begin
              carrier_ready_nxt = 1'b1;
              carrier_wait_nxt  = 1'b0;
            end else if (watchdog_expired) begin
              watchdog_event_nxt = 1'b1;
              carrier_wait_nxt = 1'b0;
              watchdog_nxt = '0;
            end
          end

          if (skip_scan) begin
            ctrl_nxt.use_scan = 1'b0;
            scan_nxt = SCAN_IDLE;

            // Settle on the bank with the carrier bin, so that its step reaches tr before release
            if (ENABLE_CDC && carrier_ready && carrier_active) begin
              scan_nxt = SCAN_CARRIER;
              if (scan_r != SCAN_CARRIER) settle_nxt = i_cfg.settle;
              else if (settle_r != '0) settle_nxt = settle_r - 16'd1;
            end

            if (carrier_settled && !stage_held) begin
              stage_nxt = STAGE_TIMING;
              scan_nxt = SCAN_IDLE;
              watchdog_nxt = '0;
            end else if (watchdog_expired) begin
              watchdog_event_nxt = 1'b1;
              watchdog_nxt = '0;
            end
          end else begin
            ctrl_nxt.use_scan = 1'b1;
            unique case (scan_r)
              SCAN_IDLE: begin
                fine_nxt = 1'b0;
                cand_nxt = scan_min;
                stop_nxt = scan_max;
                scan_min_nxt = scan_min;
                scan_max_nxt = scan_max;
                coarse_step_nxt = coarse_step;
                fine_step_nxt = fine_step;
                best_valid_nxt = 1'b0;
                best_metric_nxt = '0;
                best_disp_nxt = scan_min;
                scan_mask_nxt = (range_abs > CAND_W'(MASK_LIMIT)) ? disp_t'(MASK_LIMIT) :
                    disp_t'(range_abs);
                if (carrier_ready) begin
                  scan_nxt = SCAN_RETUNE;
                  watchdog_nxt = '0;
                end
              end
              SCAN_RETUNE: begin
                ctrl_nxt.scan_disp = disp_t'(cand_r);
                ctrl_nxt.scan_mask = scan_mask_r;
                if (swap_seen || (cand_active && watchdog_r > 20'd1)) begin
                  scan_nxt   = SCAN_SETTLE;
                  settle_nxt = i_cfg.settle;
                end else if (watchdog_expired) begin
                  watchdog_event_nxt = 1'b1;
                  scan_nxt = SCAN_IDLE;
                end
              end
              SCAN_SETTLE: begin
                if (settle_r == '0) begin
                  scan_nxt = SCAN_MEASURE;
                  metric_seen_nxt = '0;
                end else begin
                  settle_nxt = settle_r - 16'd1;
                end
              end
              SCAN_MEASURE: begin
                // The first window may straddle the settling time, so the second is scored
                if (i_status.tr.metric_valid) begin
                  metric_seen_nxt = metric_seen_r + 2'd1;
                  if (metric_seen_r == 2'd1) begin
                    scan_nxt = SCAN_NEXT;
                    if (!best_valid_r || i_status.tr.metric > best_metric_r) begin
                      best_valid_nxt  = 1'b1;
                      best_metric_nxt = i_status.tr.metric;
                      best_disp_nxt   = cand_r;
                    end
                  end
                end else if (watchdog_expired) begin
                  watchdog_event_nxt = 1'b1;
                  scan_nxt = SCAN_IDLE;
                end
              end
              SCAN_NEXT: begin
                watchdog_nxt = '0;
                if (cand_r + (fine_r ? fine_step_r : coarse_step_r) <= stop_r &&
                    (fine_r ? fine_step_r : coarse_step_r) != '0) begin
                  cand_nxt = cand_r + (fine_r ? fine_step_r : coarse_step_r);
                  scan_nxt = SCAN_RETUNE;
                end else if (!fine_r) begin
                  fine_nxt = 1'b1;
                  cand_nxt = clamp_disp(best_disp_r - coarse_step_r);
                  stop_nxt = clamp_disp(best_disp_r + coarse_step_r);
                  best_valid_nxt = 1'b0;
                  scan_nxt = SCAN_RETUNE;
                end else begin
                  result_nxt = disp_t'(best_disp_r);
                  cand_nxt   = best_disp_r;
                  scan_nxt   = SCAN_DONE;
                end
              end
              SCAN_DONE: begin
                ctrl_nxt.scan_disp = result_r;
                ctrl_nxt.scan_mask = result_r;
                if (result_active && !stage_held) begin
                  stage_nxt = STAGE_TIMING;
                  watchdog_nxt = '0;
                end else if (watchdog_expired) begin
                  watchdog_event_nxt = 1'b1;
                  scan_nxt = SCAN_IDLE;
                end
              end
              default: scan_nxt = SCAN_IDLE;
            endcase

            // A commit that changes the range or a step starts the scan over
            if (scan_r != SCAN_IDLE && scan_changed) scan_nxt = SCAN_IDLE;
          end
        end

        STAGE_TIMING: begin
          ctrl_nxt.tr_hold = 1'b0;
          ctrl_nxt.eq_freeze = 1'b1;
          ctrl_nxt.eq_dd = 1'b0;
          if (armed && exit_status && !stage_held) begin
            stage_nxt = STAGE_CMA;
            ctrl_nxt.eq_restart = 1'b1;
            ctrl_nxt.eq_freeze = 1'b0;
            watchdog_nxt = '0;
          end else if (watchdog_expired) begin
            watchdog_event_nxt = 1'b1;
            ctrl_nxt.tr_restart = 1'b1;
            watchdog_nxt = '0;
          end
        end

        STAGE_CMA: begin
          ctrl_nxt.eq_freeze = 1'b0;
          ctrl_nxt.eq_dd = 1'b0;
          if (armed && exit_status && !stage_held) begin
            stage_nxt = STAGE_FREQ;
            ctrl_nxt.foe_restart = 1'b1;
            watchdog_nxt = '0;
          end else if (watchdog_expired) begin
            watchdog_event_nxt = 1'b1;
            watchdog_nxt = '0;
            if (cma_expired_r == 2'd1) begin
              // Second expiry: the dispersion guess is the likely cause
              cma_expired_nxt = '0;
              stage_nxt = STAGE_SCAN;
              scan_nxt = SCAN_IDLE;
              ctrl_nxt.eq_restart = 1'b1;
              restart_event_nxt = 1'b1;
            end else begin
              cma_expired_nxt = cma_expired_r + 2'd1;
              ctrl_nxt.eq_restart = 1'b1;
            end
          end
        end

        STAGE_FREQ: begin
          if (armed && exit_status && !stage_held) begin
            stage_nxt = STAGE_DD;
            ctrl_nxt.eq_dd = 1'b1;
            watchdog_nxt = '0;
          end else if (watchdog_expired) begin
            watchdog_event_nxt = 1'b1;
            ctrl_nxt.foe_restart = 1'b1;
            watchdog_nxt = '0;
          end
        end

        STAGE_DD: begin
          ctrl_nxt.eq_dd = 1'b1;
          if (armed && exit_status && !stage_held) begin
            stage_nxt = STAGE_FRAME;
            ctrl_nxt.frame_restart = 1'b1;
            watchdog_nxt = '0;
          end else if (watchdog_expired) begin
            watchdog_event_nxt = 1'b1;
            ctrl_nxt.eq_dd = 1'b0;
            ctrl_nxt.eq_restart = 1'b1;
            stage_nxt = STAGE_CMA;
            watchdog_nxt = '0;
          end
        end

        STAGE_FRAME: begin
          if (armed && exit_status && !stage_held) begin
            stage_nxt = STAGE_TRACK;
            cma_expired_nxt = '0;
            frame_expired_nxt = '0;
            watchdog_nxt = '0;
          end else if (watchdog_expired) begin
            watchdog_event_nxt = 1'b1;
            watchdog_nxt = '0;
            ctrl_nxt.frame_restart = 1'b1;
            if (frame_expired_r == 2'd1) begin
              frame_expired_nxt = '0;
              ctrl_nxt.foe_restart = 1'b1;
            end else begin
              frame_expired_nxt = frame_expired_r + 2'd1;
            end
          end
        end

        STAGE_TRACK: begin
          watchdog_nxt = '0;
          if (i_status.eq.diverged) begin
            stage_nxt = STAGE_CMA;
            ctrl_nxt.eq_dd = 1'b0;
            ctrl_nxt.eq_restart = 1'b1;
            ctrl_nxt.foe_restart = 1'b1;
            ctrl_nxt.frame_restart = 1'b1;
            restart_event_nxt = 1'b1;
          end else if (i_status.frame.lock_lost && !i_status.tr.lock) begin
            // Timing is lost as well, which a frame search alone cannot bring back
            stage_nxt = STAGE_TIMING;
            ctrl_nxt.tr_restart = 1'b1;
            ctrl_nxt.eq_freeze = 1'b1;
            ctrl_nxt.eq_dd = 1'b0;
            restart_event_nxt = 1'b1;
          end else if (i_status.frame.lock_lost) begin
            stage_nxt = STAGE_FRAME;
            ctrl_nxt.frame_restart = 1'b1;
            restart_event_nxt = 1'b1;
          end else if (i_status.foe.lock_lost || i_status.foe.bound_restart) begin
            // Only the estimator restarts, DD and frame lock ride through the transient
            ctrl_nxt.foe_restart = 1'b1;
            restart_event_nxt = 1'b1;
          end
        end

        default: stage_nxt = STAGE_SCAN;
      endcase

      // Divergence restarts CMA and what follows from any stage past CMA
      if (i_status.eq.diverged && stage_r inside {STAGE_FREQ, STAGE_DD, STAGE_FRAME}) begin
        stage_nxt = STAGE_CMA;
        ctrl_nxt.eq_dd = 1'b0;
        ctrl_nxt.eq_restart = 1'b1;
        ctrl_nxt.foe_restart = 1'b1;
        ctrl_nxt.frame_restart = 1'b1;
        restart_event_nxt = 1'b1;
        watchdog_nxt = '0;
      end
    end

    if (skip_scan) ctrl_nxt.use_scan = 1'b0;

    // Every entry into the scan stage measures the carrier bin again
    if (los_wait_nxt || (stage_nxt == STAGE_SCAN && stage_r != STAGE_SCAN)) begin
      carrier_ready_nxt = 1'b0;
      carrier_wait_nxt  = 1'b0;
    end

  end

  // SEEN LOW SINCE RESTART
  // A status counts as low only in a clock after the restart reached its unit. The
  // equalizer also restarts itself on divergence.
  assign restart_issued[STAGE_TIMING] = ctrl_nxt.tr_restart;
  assign restart_issued[STAGE_CMA] = ctrl_nxt.eq_restart || i_status.eq.diverged;
  assign restart_issued[STAGE_FREQ] = ctrl_nxt.foe_restart;
  assign restart_issued[STAGE_DD] = ctrl_nxt.eq_restart || i_status.eq.diverged;
  assign restart_issued[STAGE_FRAME] = ctrl_nxt.frame_restart;

  assign restart_pending[STAGE_TIMING] = ctrl_r.tr_restart;
  assign restart_pending[STAGE_CMA] = ctrl_r.eq_restart;
  assign restart_pending[STAGE_FREQ] = ctrl_r.foe_restart;
  assign restart_pending[STAGE_DD] = ctrl_r.eq_restart;
  assign restart_pending[STAGE_FRAME] = ctrl_r.frame_restart;

  assign seen_low_nxt = ~restart_issued & (seen_low_r | (~restart_pending & ~stage_status));

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= STAGE_SCAN;
      scan_r <= SCAN_IDLE;
      fine_r <= 1'b0;
      los_wait_r <= 1'b0;
      watchdog_r <= '0;
      settle_r <= '0;
      metric_seen_r <= '0;
      cand_r <= '0;
      stop_r <= '0;
      scan_min_r <= '0;
      scan_max_r <= '0;
      coarse_step_r <= '0;
      fine_step_r <= '0;
      best_disp_r <= '0;
      best_metric_r <= '0;
      best_valid_r <= 1'b0;
      result_r <= '0;
      scan_mask_r <= '0;
      cma_expired_r <= '0;
      frame_expired_r <= '0;
      ctrl_r <= '{tr_hold: 1'b1, eq_freeze: 1'b1, default: '0};
      seen_low_r <= '0;
      watchdog_event_r <= 1'b0;
      restart_event_r <= 1'b0;
      carrier_ready_r <= 1'b0;
      carrier_wait_r <= 1'b0;
    end else begin
      stage_r <= stage_nxt;
      scan_r <= scan_nxt;
      fine_r <= fine_nxt;
      los_wait_r <= los_wait_nxt;
      watchdog_r <= watchdog_nxt;
      settle_r <= settle_nxt;
      metric_seen_r <= metric_seen_nxt;
      cand_r <= cand_nxt;
      stop_r <= stop_nxt;
      scan_min_r <= scan_min_nxt;
      scan_max_r <= scan_max_nxt;
      coarse_step_r <= coarse_step_nxt;
      fine_step_r <= fine_step_nxt;
      best_disp_r <= best_disp_nxt;
      best_metric_r <= best_metric_nxt;
      best_valid_r <= best_valid_nxt;
      result_r <= result_nxt;
      scan_mask_r <= scan_mask_nxt;
      cma_expired_r <= cma_expired_nxt;
      frame_expired_r <= frame_expired_nxt;
      ctrl_r <= ctrl_nxt;
      seen_low_r <= seen_low_nxt;
      watchdog_event_r <= watchdog_event_nxt;
      restart_event_r <= restart_event_nxt;
      carrier_ready_r <= carrier_ready_nxt;
      carrier_wait_r <= carrier_wait_nxt;
    end
  end

  // OUTPUTS
  assign o_ctrl = ctrl_r;
  assign o_status.stage = stage_r;
  assign o_status.tracking = (stage_r == STAGE_TRACK) && !los_wait_r;
  assign o_status.watchdog = watchdog_event_r;
  assign o_status.restart = restart_event_r;
  assign o_status.scan_result = result_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (!ENABLE_CDC) begin : g_no_cdc_check
    a_scan_skipped_without_cdc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ctrl.use_scan);
  end

  a_scan_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stage_r == STAGE_SCAN && scan_r == SCAN_RETUNE && scan_min_r <= scan_max_r)
      |-> (cand_r >= scan_min_r && cand_r <= scan_max_r));

  a_single_restart_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ctrl.tr_restart |=> !o_ctrl.tr_restart);

  a_los_restarts_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_status.ingress.los && !los_wait_r) |=> o_ctrl.frame_restart);

  a_no_watchdog_in_tracking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_r == STAGE_TRACK |-> !watchdog_expired);

  a_dd_only_after_cma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ctrl.eq_dd |-> !los_wait_r && stage_r inside {STAGE_DD, STAGE_FRAME, STAGE_TRACK});
`endif

endmodule
