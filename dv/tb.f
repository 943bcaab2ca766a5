dv/ref/sq_ref_lpsc_pkg.sv
dv/ref/sq_ref_pkg.sv
dv/tb/sq_tb_pkg.sv
dv/tb/sq_tb_cover_pkg.sv
dv/tb/sq_tb_uopc_pkg.sv
dv/tb/sq_tb_pred_pkg.sv
dv/tb/sq_tb_ref_time_pkg.sv
dv/tb/sq_tb_axi_mem.sv
dv/tb/sq_tb_walker.sv
dv/tb/sq_tb_backend.sv
dv/tb/sq_tb_regs.sv
dv/tb/sq_tb_reset_check.sv
dv/tb/sq_tb_cover_fetch.sv
dv/tb/sq_tb_cover_predecode.sv
dv/tb/sq_tb_cover_redirects.sv
dv/tb/sq_tb_cover_updq.sv
dv/tb/sq_tb_cover_uopc.sv
dv/tb/sq_tb_cover_ras.sv
dv/tb/sq_tb_cover_ftq.sv
dv/tb/sq_tb_cover_s2.sv
dv/tb/sq_tb_icache_watch.sv
dv/tb/sq_tb_uopc_incl.sv
dv/tb/sq_tb_cover_bind.sv
dv/tb/sq_tb_check_bind.sv
dv/tb/sq_tb_hist_check.sv
dv/tb/sq_tb_hist_commit_check.sv
dv/tb/sq_tb_ras_check.sv
dv/tb/sq_tb_pred_quiet_check.sv
dv/tb/sq_tb_updq_count.sv
dv/tb/sq_tb_btb_copies.sv
dv/tb/sq_tb_ftq_alloc_watch.sv
dv/tb/sq_tb_pred_binds.sv
dv/tb/sq_tb_ras_bind.sv
dv/tb/tb.sv
