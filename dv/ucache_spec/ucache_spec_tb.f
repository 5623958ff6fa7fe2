+incdir+rtl
dv/ucache_spec/ucache_spec_tb.sv
