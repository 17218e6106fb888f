rtl/pdsp_pkg.sv
rtl/pdsp_ingress_frac_table.sv
rtl/pdsp_ingress_frac.sv
rtl/pdsp_ingress_orth.sv
rtl/pdsp_ingress_lane.sv
rtl/pdsp_ingress_loops.sv
rtl/pdsp_ingress.sv
dv/unit/ingress/tb_ingress.sv
