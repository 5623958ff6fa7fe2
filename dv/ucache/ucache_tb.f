dv/ucache/ucache_tb_pkg.sv
dv/ucache/ucache_tb.sv
