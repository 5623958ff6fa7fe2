[tasks]
prove size5
induct size5
cover size5
prove4 size4
full size65

[options]
prove: mode prove
induct: mode prove
induct: depth 2
cover: mode cover
cover: depth 16
prove4: mode prove
full: mode prove
full: depth 2

[engines]
prove: abc pdr
induct: smtbmc yices
cover: smtbmc yices
prove4: abc pdr
full: smtbmc bitwuzla

[script]
size5: read_slang --top ftq_formal -D SYNTHESIS -D DIF_FTQ_ENTRIES=5 -I . dif_pkg.sv dif_ram_1r1w.sv dif_ftq.sv ftq_formal.sv
size4: read_slang --top ftq_formal -D SYNTHESIS -D DIF_FTQ_ENTRIES=4 -I . dif_pkg.sv dif_ram_1r1w.sv dif_ftq.sv ftq_formal.sv
size65: read_slang --top ftq_formal -D SYNTHESIS -I . dif_pkg.sv dif_ram_1r1w.sv fakeram7_128x64.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram7_64x28.sv fakeregfile_32x46.sv fakeregfile_64x64.sv dif_ftq.sv ftq_formal.sv
prep -top ftq_formal

[files]
rtl/dif_assert.svh
rtl/dif_pkg.sv
rtl/dif_ram_1r1w.sv
rtl/dif_ftq.sv
dv/formal/ftq_formal.sv
size65: rtl/macros/fakeram7_128x64.sv
size65: rtl/macros/fakeram7_2048x39.sv
size65: rtl/macros/fakeram7_256x256.sv
size65: rtl/macros/fakeram7_256x32.sv
size65: rtl/macros/fakeram7_256x34.sv
size65: rtl/macros/fakeram7_64x21.sv
size65: rtl/macros/fakeram7_64x25.sv
size65: rtl/macros/fakeram7_64x256.sv
size65: rtl/macros/fakeram7_64x28.sv
size65: rtl/macros/fakeregfile_32x46.sv
size65: rtl/macros/fakeregfile_64x64.sv
