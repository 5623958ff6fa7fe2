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
read_slang --top ras_formal -D SYNTHESIS -D DIF_RAS_FORMAL -I . dif_pkg.sv dif_ras.sv ras_formal.sv
prep -top ras_formal

[files]
rtl/dif_assert.svh
rtl/dif_pkg.sv
rtl/dif_ras.sv
dv/formal/ras_formal.sv
