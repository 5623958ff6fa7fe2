+incdir+dv/env
dv/tb/dif_ifu_if.sv
dv/env/dif_mem_pkg.sv
-f dv/model.f
dv/env/dif_env_pkg.sv
dv/tb/tb.sv
