+incdir+dv/model
+incdir+dv/unit/chain
rtl/pdsp_pkg.sv
dv/model/pdsp_model_pkg.sv
dv/unit/chain/tb_model_truth.sv
