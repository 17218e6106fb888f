// Register reset values of the carrier, frame and stream units
function automatic cfg_t reset_cfg();
  cfg_t cfg;
  cfg = '0;
  cfg.foe.m = 4'd8;
  cfg.foe.m_fast = 4'd1;
  cfg.foe.bound_updates = 8'd16;
  cfg.foe.aposteriori = 1'b0;
  cfg.foe.fast_thresh = 10'd64;
  cfg.foe.step_thresh = 10'd64;
  cfg.foe.lock_on = 10'd52;
  cfg.foe.lock_off = 10'd56;
  cfg.unwrap.snr_shift = 4'd8;
  cfg.unwrap.llr_target = 8'd64;
  cfg.frame.hdr_thresh = 8'd96;
  cfg.frame.miss_limit = 4'd3;
  cfg.frame.rel_thresh = 8'd40;
  cfg.frame.erase_half = 4'd4;
  cfg.frame.loc_margin = 8'd32;
  cfg.egress.llr_shift = 3'd3;
  return cfg;
endfunction
