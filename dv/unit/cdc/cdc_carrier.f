rtl/pdsp_pkg.sv
rtl/pdsp_cordic_vec.sv
rtl/pdsp_adder_tree.sv
rtl/pdsp_cdc_carrier_product.sv
rtl/pdsp_cdc_carrier_bin.sv
rtl/pdsp_cdc_carrier.sv
dv/unit/cdc/tb_cdc_carrier.sv
