// Return-stack checker bound into the BPU, which sees the stack's ports, the S0 block's FTQ index
// and the redirect broadcast
bind sq_bpu sq_tb_ras_check #(
    .Cfg(Cfg)
) u_ras_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cur_o        (u_ras.cur_o),
    .top_valid_o  (u_ras.top_valid_o),
    .top_o        (u_ras.top_o),
    .s0_fire_i    (u_ras.s0_fire_i),
    .s0_act_i     (u_ras.s0_act_i),
    .s0_idx_i     (alloc_idx_i),
    .restore_i    (u_ras.restore_i && !u_ras.cancel_i),
    .restore_act_i(u_ras.restore_act_i),
    .restore_idx_i(alloc_idx_i),
    .redirect_i   (redirect_o),
    .entries_i    (u_ras.entry_q),
    .ptr_i        (RasPtrBits'(u_ras.ptr_q)),
    .depth_i      ((RasPtrBits + 1)'(u_ras.depth_q))
);
