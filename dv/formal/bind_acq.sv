bind pdsp_acq pdsp_acq_props u_props (
    .i_clk,
    .i_rst_n,
    .watchdog    (i_cfg.watchdog),
    .settle      (i_cfg.settle),
    .stage       (3'(stage_r)),
    .scan        (3'(scan_r)),
    .los_wait    (los_wait_r),
    .tracking    (stage_r == STAGE_TRACK),
    .event_raised(watchdog_event_r)
);
