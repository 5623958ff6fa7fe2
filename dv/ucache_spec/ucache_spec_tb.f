+incdir+rtl
+incdir+dv
dv/ucache_spec/ucache_spec_tb.sv
