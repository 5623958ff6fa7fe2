+incdir+rtl
rtl/dif_pkg.sv
rtl/dif_ram_1rw.sv
rtl/dif_btb_l2.sv
