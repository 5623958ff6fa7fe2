+incdir+rtl
rtl/dif_pkg.sv
rtl/dif_pd_correct.sv
rtl/dif_uop_issue.sv
dv/uissue/uissue_tb.sv
