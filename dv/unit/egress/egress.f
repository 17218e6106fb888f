rtl/pdsp_pkg.sv
rtl/pdsp_ram_1r1w.sv
rtl/pdsp_egress_compact.sv
rtl/pdsp_egress.sv
dv/unit/egress/tb_egress.sv
