rtl/pdsp_pkg.sv
rtl/pdsp_acq.sv
dv/unit/acq/tb_acq.sv
