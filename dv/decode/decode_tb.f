+incdir+rtl
+incdir+dv/env
rtl/dif_pkg.sv
rtl/dif_rvc_expand.sv
rtl/dif_decoder.sv
dv/tb/dif_ifu_if.sv
dv/env/dif_mem_pkg.sv
-f dv/model.f
dv/decode/decode_tb.sv
