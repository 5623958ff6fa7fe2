+incdir+rtl
rtl/dif_pkg.sv
rtl/dif_uop_queue.sv
dv/uopq/uopq_tb.sv
