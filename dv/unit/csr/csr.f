rtl/pdsp_pkg.sv
rtl/pdsp_csr.sv
+incdir+dv/unit/csr
dv/formal/pdsp_csr_props.sv
dv/formal/bind_csr.sv
dv/cover/pdsp_csr_cover.sv
dv/cover/bind_csr.sv
dv/unit/csr/tb_csr.sv
