+incdir+rtl
rtl/dif_pkg.sv
rtl/dif_pd_correct.sv
dv/pdcorrect/pdcorrect_tb.sv
