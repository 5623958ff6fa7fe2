+incdir+rtl
rtl/dif_pkg.sv
rtl/dif_ram_1r1w.sv
rtl/dif_ram_1rw.sv
rtl/dif_fag.sv
rtl/dif_l0_btb.sv
rtl/dif_btb_l1.sv
rtl/dif_bimodal.sv
rtl/dif_hist.sv
rtl/dif_ras.sv
rtl/dif_tage.sv
rtl/dif_tage_train.sv
rtl/dif_ittage.sv
rtl/dif_ittage_train.sv
rtl/dif_ftq.sv
rtl/dif_sc.sv
rtl/dif_sc_train.sv
rtl/dif_loop_pred.sv
rtl/dif_btb_l2.sv
rtl/dif_bpu_late.sv
rtl/dif_bpu_repair.sv
rtl/dif_bpu.sv
rtl/dif_bpu_train.sv
rtl/dif_ckpt_keep.sv
rtl/dif_sweep_limit.sv
rtl/dif_predict_trace.sv
rtl/dif_predict.sv
rtl/dif_itlb.sv
rtl/dif_icache.sv
rtl/dif_icache_fill.sv
rtl/dif_prefetch.sv
rtl/dif_uop_cache_fill.sv
rtl/dif_uop_cache.sv
rtl/dif_fetch_control.sv
rtl/dif_fetch.sv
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
rtl/dif_side_join.sv
rtl/dif_ifu_top.sv
