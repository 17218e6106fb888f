dv/unit/eq/eq.vlt
rtl/pdsp_pkg.sv
rtl/pdsp_ram_1r1w.sv
rtl/pdsp_adder_tree.sv
rtl/pdsp_eq_slice_product.sv
rtl/pdsp_eq_slice.sv
rtl/pdsp_eq_ref_rom.sv
rtl/pdsp_eq_cma.sv
rtl/pdsp_eq_tap.sv
rtl/pdsp_eq_check_square.sv
rtl/pdsp_eq_check.sv
rtl/pdsp_eq_update_lane.sv
rtl/pdsp_eq_block.sv
rtl/pdsp_eq_balance.sv
rtl/pdsp_eq_rules.sv
rtl/pdsp_eq_adapt.sv
rtl/pdsp_eq.sv
dv/unit/eq/tb_eq.sv
