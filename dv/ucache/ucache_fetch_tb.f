dv/ucache/ucache_fetch_tb.sv
