[options]
timeout 1800
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL pdsp_pkg.sv pdsp_tr_gearbox.sv pdsp_tr_gearbox_props.sv formal_tr_gearbox.sv --top formal_tr_gearbox
prep -top formal_tr_gearbox

[files]
rtl/pdsp_pkg.sv
rtl/pdsp_tr_gearbox.sv
dv/formal/pdsp_tr_gearbox_props.sv
dv/formal/formal_tr_gearbox.sv
