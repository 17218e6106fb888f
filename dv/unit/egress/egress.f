rtl/pdsp_pkg.sv
rtl/pdsp_ram_1r1w.sv
rtl/pdsp_egress_compact.sv
rtl/pdsp_egress.sv
dv/formal/pdsp_egress_props.sv
dv/formal/bind_egress.sv
dv/cover/pdsp_egress_cover.sv
dv/cover/bind_egress.sv
dv/unit/egress/tb_egress.sv
