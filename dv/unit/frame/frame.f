rtl/pdsp_pkg.sv
rtl/pdsp_ram_1r1w.sv
rtl/pdsp_frame_corr.sv
rtl/pdsp_frame_lock.sv
rtl/pdsp_frame_slip.sv
rtl/pdsp_frame_align.sv
rtl/pdsp_frame_out.sv
rtl/pdsp_frame.sv
dv/formal/pdsp_frame_lock_props.sv
dv/formal/bind_frame_lock.sv
dv/cover/pdsp_frame_cover.sv
dv/cover/bind_frame.sv
dv/unit/frame/tb_frame.sv
