+incdir+rtl
rtl/dif_pkg.sv
rtl/dif_ram_1r1w.sv
rtl/dif_ittage.sv
