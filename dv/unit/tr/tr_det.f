rtl/pdsp_cordic_vec.sv
rtl/pdsp_tr_det.sv
dv/unit/tr/tb_tr_det.sv
