dv/sc/sc_tb_pkg.sv
dv/sc/sc_tb.sv
