-y rtl
+incdir+dv/model
+incdir+dv/unit/chain
rtl/pdsp_pkg.sv
rtl/pdsp_ram_1r1w.sv
rtl/pdsp_foe.sv
rtl/pdsp_cpe_lane.sv
rtl/pdsp_cpe.sv
rtl/pdsp_unwrap.sv
rtl/pdsp_frame.sv
rtl/pdsp_egress.sv
dv/model/pdsp_model_pkg.sv
dv/unit/chain/tb_chain.sv
