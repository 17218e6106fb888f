rtl/pdsp_pkg.sv
rtl/pdsp_csr.sv
+incdir+dv/unit/csr
dv/unit/csr/tb_csr.sv
