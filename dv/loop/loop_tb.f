+incdir+rtl
dv/loop/loop_tb_pkg.sv
dv/loop/loop_tb.sv
