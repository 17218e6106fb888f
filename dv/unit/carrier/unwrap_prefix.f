rtl/pdsp_unwrap_prefix.sv
dv/unit/carrier/tb_unwrap_prefix.sv
