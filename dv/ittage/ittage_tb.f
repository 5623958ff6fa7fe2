dv/ittage/ittage_tb_pkg.sv
dv/ittage/ittage_tb.sv
