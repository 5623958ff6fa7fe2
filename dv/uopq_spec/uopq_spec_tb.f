+incdir+rtl
+incdir+dv
rtl/dif_pkg.sv
rtl/dif_uop_queue.sv
dv/uopq_spec/uopq_spec_tb.sv
