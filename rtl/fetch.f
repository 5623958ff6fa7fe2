rtl/dif_pkg.sv
rtl/dif_ram_1r1w.sv
rtl/dif_ram_1rw.sv
rtl/dif_itlb.sv
rtl/dif_icache.sv
rtl/dif_icache_fill.sv
rtl/dif_prefetch.sv
rtl/dif_uop_cache_fill.sv
rtl/dif_uop_cache.sv
rtl/dif_fetch_control.sv
rtl/dif_fetch.sv
