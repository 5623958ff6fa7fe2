[tasks]
induct
cover
bmc

[options]
induct: mode prove
induct: depth 1
cover: mode cover
cover: depth 12
bmc: mode bmc
bmc: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top loop_formal -D SYNTHESIS -I . dif_pkg.sv dif_loop_pred.sv loop_formal.sv
prep -top loop_formal

[files]
rtl/dif_assert.svh
rtl/dif_pkg.sv
rtl/dif_loop_pred.sv
dv/formal/loop_trackers.svh
dv/formal/loop_formal.sv
