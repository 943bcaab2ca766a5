// Checkers bound to unit ports: instruction-cache misses and micro-op cache inclusion

bind sq_icache sq_tb_icache_watch #(
    .Cfg(Cfg)
) u_icache_watch (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lookup_i    (lookup_i),
    .lookup_pc_i (lookup_pc_i),
    .lookup_ppn_i(lookup_ppn_i),
    .hit_i       (hit_o),
    .unknown_i   (unknown_o)
);

bind sq_uopc sq_tb_uopc_incl #(
    .Cfg(Cfg)
) u_uopc_incl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hit_taken_i   (hit_taken_i),
    .lookup_block_i(lookup_block_i),
    .lookup_ppn_i  (lookup_ppn_i),
    .hit_lanes_i   (hit_lanes_o),
    .hit_uop_i     (hit_uop_o),
    .blk_valid_i   (blk_valid_i),
    .blk_pc_i      (blk_pc_i),
    .blk_ppn_i     (blk_ppn_i),
    .blk_way_i     (blk_way_i),
    .fence_i_i     (fence_i_i),
    .evict_valid_i (evict_valid_i),
    .evict_set_i   (evict_set_i),
    .evict_way_i   (evict_way_i)
);
