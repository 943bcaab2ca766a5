// Corner-case monitors, bound to unit ports so that they follow the units wherever they are placed

bind sq_fetch sq_tb_cover_fetch u_cover_fetch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tlb_req_fire_i(tlb_req_valid_o && tlb_req_ready_i),
    .tlb_req_vpn_i (tlb_req_o.vpn),
    .f1_leaves_i   ((f2_valid_o && f2_ready_i) || hit_valid_o),
    .f1_block_i    (f2_block_o)
);

bind sq_predecode sq_tb_cover_predecode u_cover_predecode (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .blk_valid_i   (blk_valid_o),
    .blk_idx_i     (blk_idx_o),
    .blk_pending_i (blk_mask_o[0]),
    .blk_start_pc_i(f2_block_i.start_pc),
    .blk_exc_i     (blk_exc_o)
);

// The registered pre-decode redirect meets the back-end redirect at the predictor's arbiter
bind sq_ifu sq_tb_cover_redirects #(
    .Cfg(Cfg)
) u_cover_redirects (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .backend_redirect_i  (redirect_valid_i),
    .backend_target_i    (redirect_i.target),
    .predecode_redirect_i(u_bpu.pd_redirect_i.valid),
    .refill_beat_i       (axi_r_valid_i && axi_r_ready_o),
    .fence_i_i           (fence_i_i)
);

bind sq_pred_updq sq_tb_cover_updq u_cover_updq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .aged_i      (aged_o),
    .pred_valid_i(pred_valid_i && !pred_kill_i)
);

bind sq_uopc sq_tb_cover_uopc #(
    .Cfg(Cfg)
) u_cover_uopc (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hit_taken_i   (hit_taken_i),
    .miss_taken_i  (miss_taken_i),
    .lookup_block_i(lookup_block_i),
    .lookup_ppn_i  (lookup_ppn_i),
    .fence_i_i     (fence_i_i),
    .evict_valid_i (evict_valid_i),
    .evict_set_i   (evict_set_i),
    .evict_way_i   (evict_way_i),
    .fill_waiting_i(fill_waiting_o),
    .blk_valid_i   (blk_valid_i),
    .blk_pc_i      (blk_pc_i),
    .blk_way_i     (blk_way_i)
);

bind sq_bpu sq_tb_cover_ras #(
    .Cfg(Cfg)
) u_cover_ras (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_i     (ras_enable_i),
    .cur_i        (ras_cur),
    .s0_fire_i    (s0_fire),
    .s0_act_i     (s0_act),
    .restore_i    (restore),
    .restore_cp_i (restore_ras),
    .restore_act_i(restore_act)
);

bind sq_ftq sq_tb_cover_ftq #(
    .Entries(Cfg.FtqEntries)
) u_cover_ftq (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .alloc_fire_i    (alloc_fire),
    .alloc_idx_i     (alloc_idx_o),
    .s2_valid_i      (s2_valid_i),
    .s2_idx_i        (s2_idx_i),
    .redirect_i      (redirect_i),
    .restore_parked_i(redirect_i.valid && redirect_i.src != SqSrcOverride && redirect_parked_same)
);

bind sq_bpu sq_tb_cover_s2 u_cover_s2 (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .backend_redirect_i  (be_redirect_valid_i),
    .backend_idx_i       (be_redirect_i.ftq_idx),
    .predecode_redirect_i(pd_redirect_i.valid),
    .redirect_i          (redirect_o),
    .alloc_valid_i       (alloc_valid_o),
    .alloc_ready_i       (alloc_ready_i),
    .alloc_idx_i         (alloc_idx_i),
    .alloc_pred_i        (alloc_pred_o),
    .s2_valid_i          (s2_valid_o),
    .s2_idx_i            (s2_idx_o),
    .s2_pred_i           (s2_pred_o)
);
