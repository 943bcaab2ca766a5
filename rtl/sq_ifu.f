sq_pkg.sv
sq_sram_macro.sv
sq_sram_sp.sv
sq_pred_updq.sv
sq_pred_array.sv
sq_btb.sv
sq_bim.sv
sq_tage_table.sv
sq_tage.sv
sq_sc_table.sv
sq_sc.sv
sq_ind_table.sv
sq_ind.sv
sq_ubtb.sv
sq_hist.sv
sq_ras.sv
sq_bpu_slot_sel.sv
sq_bpu_s2.sv
sq_loop.sv
sq_bpu.sv
sq_ftq.sv
sq_itlb.sv
sq_icache_mshr.sv
sq_icache.sv
sq_uopc_check.sv
sq_uopc_fill.sv
sq_uopc.sv
sq_fetch.sv
sq_rvc_expand.sv
sq_predecode.sv
sq_align.sv
sq_f2_reg.sv
sq_pd_align.sv
sq_decode_lane.sv
sq_decode.sv
sq_rotate.sv
sq_uopq.sv
sq_regs.sv
sq_ifu.sv
sq_ifu_large.sv
sq_ifu_small.sv
