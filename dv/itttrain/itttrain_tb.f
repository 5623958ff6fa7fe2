+incdir+rtl
rtl/dif_pkg.sv
rtl/dif_ittage_train.sv
dv/itttrain/itttrain_tb.sv
