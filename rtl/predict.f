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
rtl/dif_loop_pred.sv
rtl/dif_ftq.sv
rtl/dif_sc.sv
rtl/dif_sc_train.sv
rtl/dif_btb_l2.sv
rtl/dif_bpu_late.sv
rtl/dif_bpu_repair.sv
rtl/dif_bpu.sv
rtl/dif_bpu_train.sv
rtl/dif_ckpt_keep.sv
rtl/dif_sweep_limit.sv
rtl/dif_predict_trace.sv
rtl/dif_predict.sv
