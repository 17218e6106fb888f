rtl/pdsp_pkg.sv
+incdir+dv/top
dv/top/pdsp_tb_if.sv
dv/top/pdsp_tb_pkg.sv
dv/top/tb_scoreboard.sv
