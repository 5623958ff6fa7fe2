+incdir+rtl
+incdir+dv
rtl/dif_pkg.sv
rtl/dif_prefetch.sv
dv/prefetch_spec/prefetch_spec_tb.sv
