[tasks]
induct
cover

[options]
induct: mode prove
induct: depth 1
cover: mode cover
cover: depth 24

[engines]
induct: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top hist_formal -D SYNTHESIS -D DIF_HIST_FORMAL -I . dif_pkg.sv dif_hist.sv hist_formal.sv
prep -top hist_formal

[files]
rtl/dif_assert.svh
rtl/dif_pkg.sv
rtl/dif_hist.sv
dv/formal/hist_formal.sv
