+incdir+rtl
rtl/dif_pkg.sv
rtl/dif_loop_pred.sv
