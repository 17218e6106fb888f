[options]
timeout 1800
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL pdsp_pkg.sv pdsp_csr.sv pdsp_csr_props.sv bind_csr.sv formal_csr.sv --top formal_csr
prep -top formal_csr

[files]
rtl/pdsp_pkg.sv
rtl/pdsp_csr.sv
dv/formal/pdsp_csr_props.sv
dv/formal/bind_csr.sv
dv/formal/formal_csr.sv
