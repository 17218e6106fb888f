[options]
timeout 1800
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL pdsp_pkg.sv pdsp_acq.sv pdsp_acq_props.sv bind_acq.sv formal_acq.sv --top formal_acq
prep -top formal_acq

[files]
rtl/pdsp_pkg.sv
rtl/pdsp_acq.sv
dv/formal/pdsp_acq_props.sv
dv/formal/bind_acq.sv
dv/formal/formal_acq.sv
