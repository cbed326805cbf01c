+incdir+dv/tb
dv/tb/svl2_tb_pkg.sv
dv/tb/svl2_tb_top.sv
dv/tb/svl2_tb_checkers.sv
