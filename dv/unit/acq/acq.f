rtl/pdsp_pkg.sv
rtl/pdsp_acq.sv
dv/formal/pdsp_acq_props.sv
dv/formal/bind_acq.sv
dv/cover/pdsp_acq_cover.sv
dv/cover/bind_acq.sv
dv/unit/acq/tb_acq.sv
