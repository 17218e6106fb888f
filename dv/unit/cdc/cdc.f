rtl/pdsp_pkg.sv
rtl/pdsp_cdc_pkg.sv
rtl/pdsp_cdc_cmul.sv
rtl/pdsp_cdc_sdf_lane.sv
rtl/pdsp_cdc_sdf.sv
rtl/pdsp_cdc_spatial_lane.sv
rtl/pdsp_cdc_spatial_stage.sv
rtl/pdsp_cdc_spatial.sv
rtl/pdsp_cdc_fft.sv
rtl/pdsp_cdc_ifft.sv
rtl/pdsp_cos_table.sv
rtl/pdsp_sincos.sv
rtl/pdsp_sincos_reg.sv
rtl/pdsp_cdc_coef_control.sv
rtl/pdsp_cdc_coef_writer.sv
rtl/pdsp_cdc_coef.sv
rtl/pdsp_cdc_carrier_product.sv
rtl/pdsp_cdc_carrier_bin.sv
rtl/pdsp_cdc_carrier.sv
rtl/pdsp_cdc_recentre.sv
rtl/pdsp_cordic_vec.sv
rtl/pdsp_adder_tree.sv
rtl/pdsp_cdc_bank_lane.sv
rtl/pdsp_cdc_bank.sv
rtl/pdsp_cdc_block_window.sv
rtl/pdsp_cdc_block_feed.sv
rtl/pdsp_cdc_block.sv
rtl/pdsp_cdc_outbuf_round.sv
rtl/pdsp_cdc_outbuf_lane.sv
rtl/pdsp_cdc_outbuf.sv
rtl/pdsp_cdc.sv
dv/unit/cdc/tb_cdc.sv
