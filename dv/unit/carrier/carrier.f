rtl/pdsp_pkg.sv
rtl/pdsp_cordic_vec.sv
rtl/pdsp_adder_tree.sv
rtl/pdsp_cos_table.sv
rtl/pdsp_sincos.sv
rtl/pdsp_unwrap_prefix.sv
rtl/pdsp_foe_step.sv
rtl/pdsp_foe_lock.sv
rtl/pdsp_foe.sv
rtl/pdsp_cpe_lane.sv
rtl/pdsp_cpe.sv
rtl/pdsp_unwrap.sv
rtl/pdsp_csr.sv
dv/cover/pdsp_unwrap_cover.sv
dv/cover/bind_unwrap.sv
dv/unit/carrier/carrier_model.sv
dv/unit/carrier/tb_carrier.sv
