rtl/pdsp_pkg.sv
rtl/pdsp_cdc_pkg.sv
rtl/pdsp_cos_table.sv
rtl/pdsp_sincos.sv
rtl/pdsp_sincos_reg.sv
rtl/pdsp_cdc_coef_control.sv
rtl/pdsp_cdc_coef_writer.sv
rtl/pdsp_cdc_coef.sv
dv/unit/cdc/tb_cdc_coef.sv
