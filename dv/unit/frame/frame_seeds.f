rtl/pdsp_pkg.sv
dv/unit/frame/tb_frame_seeds.sv
