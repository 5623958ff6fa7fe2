+incdir+rtl
rtl/dif_pkg.sv
rtl/dif_bpu_train.sv
dv/itttrain/commit_tb.sv
