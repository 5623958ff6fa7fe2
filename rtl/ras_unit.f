rtl/dif_pkg.sv
rtl/dif_ras.sv
