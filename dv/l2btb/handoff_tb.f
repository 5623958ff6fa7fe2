+incdir+rtl
rtl/dif_pkg.sv
rtl/dif_bpu_train.sv
dv/l2btb/handoff_tb.sv
