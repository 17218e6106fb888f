[options]
timeout 1800
mode prove

[engines]
abc pdr

[script]
read_slang pdsp_unwrap_prefix.sv formal_unwrap_prefix.sv --top formal_unwrap_prefix -G LANES=4
prep -top formal_unwrap_prefix

[files]
rtl/pdsp_unwrap_prefix.sv
dv/formal/formal_unwrap_prefix.sv
