rtl/pdsp_pkg.sv
rtl/pdsp_ram_1r1w.sv
rtl/pdsp_frame_corr.sv
rtl/pdsp_frame_lock.sv
rtl/pdsp_frame_slip.sv
rtl/pdsp_frame.sv
dv/unit/frame/tb_frame.sv
