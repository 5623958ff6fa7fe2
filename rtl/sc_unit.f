+incdir+rtl
rtl/dif_pkg.sv
rtl/dif_ram_1r1w.sv
rtl/dif_sc.sv
rtl/dif_sc_train.sv
