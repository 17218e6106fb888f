rtl/pdsp_cos_table.sv
rtl/pdsp_sincos.sv
dv/unit/sincos/tb_sincos.sv
