rtl/pdsp_cdc_pkg.sv
rtl/pdsp_cdc_cmul.sv
rtl/pdsp_cdc_sdf_lane.sv
rtl/pdsp_cdc_sdf.sv
rtl/pdsp_cdc_spatial_lane.sv
rtl/pdsp_cdc_spatial_stage.sv
rtl/pdsp_cdc_spatial.sv
rtl/pdsp_cdc_fft.sv
rtl/pdsp_cdc_ifft.sv
dv/unit/cdc/tb_cdc_transform.sv
