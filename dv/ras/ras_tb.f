+incdir+rtl
+incdir+dv/formal
dv/ras/ras_tb_pkg.sv
dv/ras/ras_tb.sv
dv/formal/ras_props.sv
