rtl/pdsp_cordic_vec.sv
rtl/pdsp_tr_det_angle.sv
rtl/pdsp_tr_det_norm.sv
rtl/pdsp_tr_det.sv
dv/unit/tr/tb_tr_det.sv
