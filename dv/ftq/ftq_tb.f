+incdir+dv/ftq
dv/ftq/ftq_if.sv
dv/ftq/ftq_tb_pkg.sv
dv/ftq/ftq_tb.sv
dv/formal/ftq_props.sv
