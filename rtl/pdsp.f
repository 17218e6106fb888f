rtl/pdsp_pkg.sv
rtl/pdsp_ram_1p.sv
rtl/pdsp_ram_1r1w.sv
rtl/pdsp_csr.sv
rtl/pdsp_ingress_frac_table.sv
rtl/pdsp_ingress_frac.sv
rtl/pdsp_ingress_orth.sv
rtl/pdsp_ingress_lane.sv
rtl/pdsp_ingress_loops.sv
rtl/pdsp_ingress.sv
rtl/pdsp_cdc_pkg.sv
rtl/pdsp_cdc_cmul.sv
rtl/pdsp_cdc_sdf_lane.sv
rtl/pdsp_cdc_sdf.sv
rtl/pdsp_cdc_spatial_lane.sv
rtl/pdsp_cdc_spatial_stage.sv
rtl/pdsp_cdc_spatial.sv
rtl/pdsp_cdc_fft.sv
rtl/pdsp_cdc_ifft.sv
rtl/pdsp_cdc_coef_control.sv
rtl/pdsp_cdc_coef_writer.sv
rtl/pdsp_cdc_coef.sv
rtl/pdsp_cdc_carrier_product.sv
rtl/pdsp_cdc_carrier_bin.sv
rtl/pdsp_cdc_carrier.sv
rtl/pdsp_cdc_recentre.sv
rtl/pdsp_cdc_bank_lane.sv
rtl/pdsp_cdc_bank.sv
rtl/pdsp_cdc_block_window.sv
rtl/pdsp_cdc_block_feed.sv
rtl/pdsp_cdc_block.sv
rtl/pdsp_cdc_outbuf_round.sv
rtl/pdsp_cdc_outbuf_lane.sv
rtl/pdsp_cdc_outbuf.sv
rtl/pdsp_cdc.sv
rtl/pdsp_tr_nco.sv
rtl/pdsp_tr_farrow.sv
rtl/pdsp_tr_gearbox.sv
rtl/pdsp_tr_ted_element.sv
rtl/pdsp_tr_ted.sv
rtl/pdsp_tr_det_angle.sv
rtl/pdsp_tr_det_norm.sv
rtl/pdsp_tr_det.sv
rtl/pdsp_tr_select.sv
rtl/pdsp_tr_loop.sv
rtl/pdsp_tr.sv
rtl/pdsp_eq_slice_product.sv
rtl/pdsp_eq_slice.sv
rtl/pdsp_eq_ref_rom.sv
rtl/pdsp_eq_cma.sv
rtl/pdsp_eq_tap.sv
rtl/pdsp_eq_check_square.sv
rtl/pdsp_eq_check.sv
rtl/pdsp_eq_update_lane.sv
rtl/pdsp_eq_block.sv
rtl/pdsp_eq_balance.sv
rtl/pdsp_eq_rules.sv
rtl/pdsp_eq_adapt.sv
rtl/pdsp_eq.sv
rtl/pdsp_cordic_vec.sv
rtl/pdsp_adder_tree.sv
rtl/pdsp_cos_table.sv
rtl/pdsp_sincos.sv
rtl/pdsp_sincos_reg.sv
rtl/pdsp_unwrap_prefix.sv
rtl/pdsp_foe_step.sv
rtl/pdsp_foe_lock.sv
rtl/pdsp_foe.sv
rtl/pdsp_cpe_lane.sv
rtl/pdsp_cpe.sv
rtl/pdsp_unwrap.sv
rtl/pdsp_frame_corr.sv
rtl/pdsp_frame_lock.sv
rtl/pdsp_frame_slip.sv
rtl/pdsp_frame_align.sv
rtl/pdsp_frame_out.sv
rtl/pdsp_frame.sv
rtl/pdsp_egress_compact.sv
rtl/pdsp_egress.sv
rtl/pdsp_acq.sv
rtl/pdsp_square.sv
rtl/pdsp_mon_evm.sv
rtl/pdsp_mon_taps.sv
rtl/pdsp_mon.sv
rtl/pdsp_top.sv
