-f dv/tb_ports.f
+incdir+dv/formal
dv/formal/ftq_props.sv
dv/formal/hist_props.sv
dv/formal/ras_props.sv
dv/formal/loop_props.sv
dv/formal/sc_props.sv
dv/formal/l2_props.sv
dv/formal/arb_cover.sv
dv/tb/decode_rate_probe.sv
dv/tb/fetch_resp_probe.sv
