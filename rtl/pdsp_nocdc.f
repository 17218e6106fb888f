rtl/pdsp_pkg.sv
rtl/pdsp_ram_1p.sv
rtl/pdsp_ram_1r1w.sv
rtl/pdsp_csr.sv
rtl/pdsp_ingress.sv
rtl/pdsp_tr.sv
rtl/pdsp_eq.sv
rtl/pdsp_foe.sv
rtl/pdsp_cpe.sv
rtl/pdsp_unwrap.sv
rtl/pdsp_frame.sv
rtl/pdsp_egress.sv
rtl/pdsp_acq.sv
rtl/pdsp_mon.sv
rtl/pdsp_top.sv
