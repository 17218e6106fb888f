[tasks]
bounds
order
reach

[options]
timeout 1800
bounds: mode prove
bounds: depth 8
order: mode bmc
order: depth 16
reach: mode cover
reach: depth 16

[engines]
smtbmc yices

[script]
bounds: read_slang -D FORMAL -D FORMAL_BUFFER pdsp_pkg.sv pdsp_ram_1r1w.sv pdsp_egress_compact.sv pdsp_egress.sv pdsp_egress_props.sv formal_egress.sv --top formal_egress
~bounds: read_slang -D FORMAL pdsp_pkg.sv pdsp_ram_1r1w.sv pdsp_egress_compact.sv pdsp_egress.sv pdsp_egress_props.sv formal_egress.sv --top formal_egress
prep -top formal_egress
memory_map
opt_clean

[files]
rtl/pdsp_pkg.sv
rtl/pdsp_ram_1r1w.sv
rtl/pdsp_egress_compact.sv
rtl/pdsp_egress.sv
dv/formal/pdsp_egress_props.sv
dv/formal/formal_egress.sv
