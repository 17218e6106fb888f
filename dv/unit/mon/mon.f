rtl/pdsp_pkg.sv
rtl/pdsp_ram_1p.sv
rtl/pdsp_adder_tree.sv
rtl/pdsp_cos_table.sv
rtl/pdsp_sincos.sv
rtl/pdsp_square.sv
rtl/pdsp_mon_evm.sv
rtl/pdsp_mon_taps.sv
rtl/pdsp_mon.sv
dv/unit/mon/tb_mon.sv
