+incdir+rtl
rtl/dif_pkg.sv
rtl/dif_ram_1r1w.sv
rtl/dif_ram_1rw.sv
dv/ram/ram_tb_pkg.sv
dv/ram/ram_1r1w_check.sv
dv/ram/ram_1rw_check.sv
dv/ram/ram_tb.sv
