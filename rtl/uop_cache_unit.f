+incdir+rtl
rtl/dif_pkg.sv
rtl/dif_ram_1rw.sv
rtl/dif_uop_cache_fill.sv
rtl/dif_uop_cache.sv
