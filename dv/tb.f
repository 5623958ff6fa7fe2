+incdir+dv/env
+incdir+dv/formal
dv/tb/dif_ifu_if.sv
dv/env/dif_mem_pkg.sv
-f dv/model.f
dv/env/dif_env_pkg.sv
dv/tb/tb.sv
dv/formal/ftq_props.sv
dv/formal/hist_props.sv
dv/formal/ras_props.sv
dv/formal/loop_props.sv
dv/formal/sc_props.sv
dv/formal/l2_props.sv
dv/formal/arb_cover.sv
