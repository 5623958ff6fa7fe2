dv/l2btb/l2btb_tb_pkg.sv
dv/l2btb/l2btb_tb.sv
