rtl/dif_pkg.sv
rtl/dif_rvc_expand.sv
rtl/dif_decoder.sv
rtl/dif_pd_correct.sv
rtl/dif_predecode.sv
rtl/dif_aligner.sv
rtl/dif_ibuf.sv
rtl/dif_decode.sv
rtl/dif_uop_issue.sv
rtl/dif_uop_fill.sv
rtl/dif_uop_queue.sv
rtl/dif_path_merge.sv
rtl/dif_deliver.sv
