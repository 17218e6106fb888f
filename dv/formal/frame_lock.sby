[options]
timeout 1800
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL pdsp_pkg.sv pdsp_frame_lock.sv pdsp_frame_lock_props.sv bind_frame_lock.sv formal_frame_lock.sv --top formal_frame_lock
prep -top formal_frame_lock

[files]
rtl/pdsp_pkg.sv
rtl/pdsp_frame_lock.sv
dv/formal/pdsp_frame_lock_props.sv
dv/formal/bind_frame_lock.sv
dv/formal/formal_frame_lock.sv
