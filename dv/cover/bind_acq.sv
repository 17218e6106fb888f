bind pdsp_acq pdsp_acq_cover u_cover (
    .i_clk,
    .i_rst_n,
    .stage         (3'(stage_r)),
    .los_wait      (los_wait_r),
    .watchdog_event(watchdog_event_r),
    .frame_expired (frame_expired_r)
);
