// Predictor checkers bound into the design
bind sq_hist sq_tb_hist_check #(
    .Cfg(Cfg)
) u_hist_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cur_o         (cur_o),
    .restore_i     (restore_i && !cancel_i),
    .restore_cp_i  (restore_cp_i),
    .restore_bits_i(restore_bits_i)
);

bind sq_ftq sq_tb_hist_commit_check #(
    .Cfg(Cfg)
) u_hist_commit_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_valid_i (alloc_valid_i),
    .alloc_pc_i    (alloc_pc_i),
    .alloc_ready_o (alloc_ready_o),
    .alloc_idx_o   (alloc_idx_o),
    .commit_valid_i(commit_valid_i),
    .commit_idx_i  (commit_idx_i),
    .redirect_i    (redirect_i),
    .update_o      (update_o)
);

bind sq_tage sq_tb_pred_quiet_check #(
    .Limit(Cfg.TageRows)
) u_quiet_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enable_i    (enable_i),
    .busy_o      (busy_o),
    .resp_valid_o(resp_valid_o)
);

bind sq_ind sq_tb_pred_quiet_check #(
    .Limit(Cfg.IndirectEntries)
) u_quiet_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enable_i    (enable_i),
    .busy_o      (busy_o),
    .resp_valid_o(resp_valid_o)
);

bind sq_pred_updq sq_tb_updq_count u_count (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_drop_o (push_drop_o),
    .sweep_o     (sweep_o)
);

// The bimodal predictor holds an update that meets a full queue and pushes it again, so its
// updates and drops are counted at its own port rather than at its queue
bind sq_bim sq_tb_updq_count u_bim_count (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(update_send),
    .push_drop_o (drop_o),
    .sweep_o     (busy_o)
);

bind sq_btb sq_tb_btb_copies #(
    .Cfg(Cfg)
) u_btb_copies (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i({
      u_array.g_bank[3].g_lane[3].u_ram.req_i,
      u_array.g_bank[3].g_lane[2].u_ram.req_i,
      u_array.g_bank[3].g_lane[1].u_ram.req_i,
      u_array.g_bank[3].g_lane[0].u_ram.req_i,
      u_array.g_bank[2].g_lane[3].u_ram.req_i,
      u_array.g_bank[2].g_lane[2].u_ram.req_i,
      u_array.g_bank[2].g_lane[1].u_ram.req_i,
      u_array.g_bank[2].g_lane[0].u_ram.req_i,
      u_array.g_bank[1].g_lane[3].u_ram.req_i,
      u_array.g_bank[1].g_lane[2].u_ram.req_i,
      u_array.g_bank[1].g_lane[1].u_ram.req_i,
      u_array.g_bank[1].g_lane[0].u_ram.req_i,
      u_array.g_bank[0].g_lane[3].u_ram.req_i,
      u_array.g_bank[0].g_lane[2].u_ram.req_i,
      u_array.g_bank[0].g_lane[1].u_ram.req_i,
      u_array.g_bank[0].g_lane[0].u_ram.req_i
    }),
    .we_i({
      u_array.g_bank[3].g_lane[0].u_ram.we_i,
      u_array.g_bank[2].g_lane[0].u_ram.we_i,
      u_array.g_bank[1].g_lane[0].u_ram.we_i,
      u_array.g_bank[0].g_lane[0].u_ram.we_i
    }),
    .addr_i({
      u_array.g_bank[3].g_lane[0].u_ram.addr_i,
      u_array.g_bank[2].g_lane[0].u_ram.addr_i,
      u_array.g_bank[1].g_lane[0].u_ram.addr_i,
      u_array.g_bank[0].g_lane[0].u_ram.addr_i
    }),
    .wdata_i({
      u_array.g_bank[3].g_lane[0].u_ram.wdata_i,
      u_array.g_bank[2].g_lane[0].u_ram.wdata_i,
      u_array.g_bank[1].g_lane[0].u_ram.wdata_i,
      u_array.g_bank[0].g_lane[0].u_ram.wdata_i
    }),
    .rdata_i(bank_rdata),
    .resp_valid_i(resp_valid_q),
    .resp_bank_i(resp_bank_q)
);

bind sq_ftq sq_tb_ftq_alloc_watch u_alloc_watch (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_valid_i(alloc_valid_i),
    .alloc_ready_o(alloc_ready_o),
    .alloc_idx_o  (alloc_idx_o)
);
