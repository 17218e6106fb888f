rtl/pdsp_ram_1r1w.sv
rtl/pdsp_ram_1p.sv
dv/unit/ram/pdk_macros.sv
dv/unit/ram/tb_ram.sv
