[tasks]
induct blocks6
cover blocks6
induct12 blocks12
bmc blocks6

[options]
induct: mode prove
induct: depth 1
induct12: mode prove
induct12: depth 1
cover: mode cover
cover: depth 12
bmc: mode bmc
bmc: depth 8

[engines]
smtbmc bitwuzla

[script]
blocks6: read_slang --top ras_formal -D SYNTHESIS -D DIF_RAS_FORMAL -I . dif_pkg.sv dif_ras.sv ras_formal.sv
blocks12: read_slang --top ras_formal -G Blocks=12 -D SYNTHESIS -D DIF_RAS_FORMAL -I . dif_pkg.sv dif_ras.sv ras_formal.sv
prep -top ras_formal

[files]
rtl/dif_assert.svh
rtl/dif_pkg.sv
rtl/dif_ras.sv
dv/formal/ras_stack.svh
dv/formal/ras_formal.sv
