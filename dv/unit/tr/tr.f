rtl/pdsp_pkg.sv
rtl/pdsp_tr_nco.sv
rtl/pdsp_tr_farrow.sv
rtl/pdsp_tr_gearbox.sv
rtl/pdsp_adder_tree.sv
rtl/pdsp_tr_ted_element.sv
rtl/pdsp_tr_ted.sv
rtl/pdsp_cordic_vec.sv
rtl/pdsp_tr_det_angle.sv
rtl/pdsp_tr_det_norm.sv
rtl/pdsp_tr_det.sv
rtl/pdsp_tr_select.sv
rtl/pdsp_tr_loop.sv
rtl/pdsp_tr.sv
dv/formal/pdsp_tr_gearbox_props.sv
dv/formal/bind_tr_gearbox.sv
dv/unit/tr/tb_tr.sv
