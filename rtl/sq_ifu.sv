// Squall-IFU top level.
// The BPU predicts one block per cycle into the FTQ, the fetch pipeline takes blocks from the FTQ
// through translation, the instruction cache, pre-decode, alignment and decode, and the micro-op
// queue drives the back-end port. Every redirect is ranked once in the BPU and broadcast from there.
module sq_ifu
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    parameter type tlb_req_t = sq_tlb_req_t,
    parameter type tlb_rsp_t = sq_tlb_rsp_t,
    parameter type axi_ar_t = sq_axi_ar_t,
    parameter type axi_r_t = sq_axi_r_large_t,
    parameter type reg_req_t = sq_reg_req_t,
    parameter type reg_rsp_t = sq_reg_rsp_t,
    localparam int unsigned DecodeWidth = Cfg.DecodeWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input sq_vaddr_t boot_pc_i,

    // Micro-ops
    output logic [DecodeWidth-1:0] uop_valid_o,
    output sq_uop_t [DecodeWidth-1:0] uop_o,
    input logic uop_ready_i,

    // Back-end redirect and commit
    input logic redirect_valid_i,
    input sq_be_redirect_t redirect_i,
    input logic [CommitWidth-1:0] commit_valid_i,
    input sq_ftq_idx_t commit_idx_i,

    // FTQ PC read
    input  sq_ftq_idx_t [CommitWidth-1:0] pc_rd_idx_i,
    output sq_vaddr_t   [CommitWidth-1:0] pc_rd_start_o,
    output sq_vaddr_t   [CommitWidth-1:0] pc_rd_next_o,

    // Fences and context
    input logic fence_i_i,
    input logic sfence_vma_i,
    input sq_priv_e priv_i,
    input sq_satp_mode_e satp_mode_i,
    input sq_asid_t asid_i,

    // Shared TLB
    output logic tlb_req_valid_o,
    output tlb_req_t tlb_req_o,
    input logic tlb_req_ready_i,
    input logic tlb_rsp_valid_i,
    input tlb_rsp_t tlb_rsp_i,

    // AXI4 read master
    output logic axi_ar_valid_o,
    output axi_ar_t axi_ar_o,
    input logic axi_ar_ready_i,
    input logic axi_r_valid_i,
    input axi_r_t axi_r_i,
    output logic axi_r_ready_o,

    // Registers
    input logic reg_req_valid_i,
    input reg_req_t reg_req_i,
    output logic reg_rsp_valid_o,
    output reg_rsp_t reg_rsp_o
);

  localparam int unsigned FetchBits = Cfg.FetchBytes * 8;
  localparam int unsigned PacketBits = $clog2(Cfg.FetchBytes);
  localparam int unsigned BaseBits = VaddrBits - PacketBits;
  localparam int unsigned HitWidth = 2 * DecodeWidth;
  localparam int unsigned IcWayBits = $clog2(Cfg.IcacheWays);
  localparam int unsigned IcSetBits = $clog2(
      Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.IcacheLineBytes)
  );

  // Redirect broadcast and FTQ order
  sq_redirect_t redirect_arb;
  sq_redirect_t redirect;
  sq_ftq_idx_t ftq_head;

  // BPU to FTQ
  logic alloc_valid;
  logic alloc_ready;
  sq_ftq_idx_t alloc_idx;
  logic alloc_phase;
  sq_vaddr_t alloc_pc;
  sq_vaddr_t alloc_next_pc;
  sq_pred_t alloc_pred;
  logic s2_valid;
  sq_ftq_idx_t s2_idx;
  sq_pred_t s2_pred;
  sq_pred_meta_t s2_meta;
  sq_pred_update_t update;
  logic restore_valid;
  logic restore_from_s2;
  sq_hist_cp_t restore_hist;
  sq_ras_cp_t restore_ras;
  sq_hist_bits_t restore_bits;
  sq_ras_act_t restore_act;
  sq_ftq_ptr_t restore_ptr;
  sq_loop_meta_t restore_loop;
  sq_vaddr_t restore_pc;
  sq_hw_t restore_end;
  logic restore_taken;
  logic restore_empty;
  logic retire_valid;
  sq_ftq_ptr_t retire_ptr;
  logic s2_live;

  // FTQ to F0
  logic fetch_valid;
  logic fetch_ready;
  sq_fetch_block_t fetch_block;

  // F1 to F2
  logic f2_valid;
  logic f2_ready;
  sq_fetch_block_t f2_block;
  logic [FetchBits-1:0] f2_data;
  sq_exc_e f2_exc;
  logic f2_build;
  sq_ppn_t f2_ppn;
  logic [IcWayBits-1:0] f2_way;

  // F2 register to pre-decode
  logic pd_valid;
  logic pd_ready;
  sq_fetch_block_t pd_block;
  logic [FetchBits-1:0] pd_data;
  sq_exc_e pd_exc;
  logic pd_build;
  sq_ppn_t pd_ppn;
  logic [IcWayBits-1:0] pd_way;

  // Pre-decode results, from F2 or from a micro-op cache hit
  sq_pd_redirect_t pd_redirect_f2;
  logic pd_summary_valid_f2;
  sq_ftq_idx_t pd_summary_idx_f2;
  sq_pd_summary_t pd_summary_f2;
  logic pd_pend;
  sq_hw_t pd_end;
  logic pd_trail_valid;
  logic [15:0] pd_trail_half;
  logic [4:0] pd_count;
  sq_pd_redirect_t pd_redirect_base;
  sq_pd_redirect_t pd_redirect;
  sq_pd_redirect_t pd_redirect_q;
  sq_pd_redirect_t pd_redirect_arb;
  logic pd_redirect_valid;
  logic pd_redirect_valid_q;
  logic pd_from_hit_q;
  logic s2_override;
  logic pd_redirect_killed;
  logic pd_summary_valid;
  sq_ftq_idx_t pd_summary_idx;
  sq_pd_summary_t pd_summary;

  // F3 to F4
  logic [DecodeWidth-1:0] inst_valid;
  sq_inst_t [DecodeWidth-1:0] inst;
  logic inst_ready;

  // F4 to micro-op queue
  logic [DecodeWidth-1:0] dec_valid;
  sq_uop_t [DecodeWidth-1:0] dec_uop;
  logic dec_ready;

  // Micro-op cache hits, pending half and fill cancels
  logic hit_valid;
  logic hit_killed;
  logic [HitWidth-1:0] hit_lanes;
  sq_uop_t [HitWidth-1:0] hit_uop;
  sq_pd_summary_t hit_summary;
  sq_pd_redirect_t hit_redirect;
  logic hit_trail_valid;
  logic [15:0] hit_trail_half;
  logic hit_skip;
  logic pend_skip;
  logic hit_ready;
  logic [HitWidth-1:0] hit_row_valid;
  logic pend_valid;
  logic [BaseBits-1:0] pend_base;
  sq_ftq_idx_t pend_next_idx;
  logic build_cancel;
  logic evict_valid;
  logic [IcSetBits-1:0] evict_set;
  logic [IcWayBits-1:0] evict_way;
  logic uopc_hit;
  logic uopc_miss;
  logic last_valid;
  sq_ftq_idx_t last_idx;
  logic last_fits;
  logic last_cut;
  sq_pd_redirect_t last_redirect;
  logic last_held;
  logic keep_ready;
  logic override_wins;
  logic uopc_keep;
  logic uopc_rest;
  logic rest_live;
  sq_ftq_idx_t rest_idx;
  logic rest_dead;
  logic rest_in_f2;
  logic rest_drop;
  logic pend_evicted_q;

  // Register block controls and events
  logic ubtb_enable;
  logic btb_enable;
  logic bim_enable;
  logic tage_enable;
  logic ras_enable;
  logic ind_enable;
  logic sc_enable;
  logic loop_enable;
  logic uopc_enable;
  logic prefetch_enable;
  logic update_drop;
  logic icache_miss;
  logic itlb_miss;
  logic [4:0] uops_delivered;
  logic [1:0] sc_invert_right;
  logic [1:0] sc_invert_wrong;
  logic [1:0] loop_right;
  logic [1:0] loop_wrong;
  logic [1:0] loop_lost;
  logic [LoopEntryBits:0] loop_desync;
  sq_perf_t perf;

  sq_bpu #(
      .Cfg(Cfg)
  ) u_bpu (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boot_pc_i          (boot_pc_i),
      .be_redirect_valid_i(redirect_valid_i),
      .be_redirect_i      (redirect_i),
      .pd_redirect_i      (pd_redirect_arb),
      .redirect_o         (redirect_arb),
      .alloc_valid_o      (alloc_valid),
      .alloc_pc_o         (alloc_pc),
      .alloc_next_pc_o    (alloc_next_pc),
      .alloc_pred_o       (alloc_pred),
      .alloc_ready_i      (alloc_ready),
      .alloc_idx_i        (alloc_idx),
      .alloc_phase_i      (alloc_phase),
      .s2_valid_o         (s2_valid),
      .s2_live_o          (s2_live),
      .s2_idx_o           (s2_idx),
      .s2_pred_o          (s2_pred),
      .s2_meta_o          (s2_meta),
      .s2_override_o      (s2_override),
      .restore_valid_i    (restore_valid),
      .restore_from_s2_i  (restore_from_s2),
      .restore_hist_i     (restore_hist),
      .restore_ras_i      (restore_ras),
      .restore_bits_i     (restore_bits),
      .restore_act_i      (restore_act),
      .restore_ptr_i      (restore_ptr),
      .restore_loop_i     (restore_loop),
      .restore_pc_i       (restore_pc),
      .restore_end_i      (restore_end),
      .restore_taken_i    (restore_taken),
      .restore_empty_i    (restore_empty),
      .update_i           (update),
      .retire_valid_i     (retire_valid),
      .retire_ptr_i       (retire_ptr),
      .ubtb_enable_i      (ubtb_enable),
      .btb_enable_i       (btb_enable),
      .bim_enable_i       (bim_enable),
      .tage_enable_i      (tage_enable),
      .ras_enable_i       (ras_enable),
      .ind_enable_i       (ind_enable),
      .sc_enable_i        (sc_enable),
      .loop_enable_i      (loop_enable),
      .update_drop_o      (update_drop),
      .sc_invert_right_o  (sc_invert_right),
      .sc_invert_wrong_o  (sc_invert_wrong),
      .loop_right_o       (loop_right),
      .loop_wrong_o       (loop_wrong),
      .loop_lost_o        (loop_lost),
      .loop_desync_o      (loop_desync)
  );

  sq_ftq #(
      .Cfg(Cfg)
  ) u_ftq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (alloc_valid),
      .alloc_pc_i        (alloc_pc),
      .alloc_next_pc_i   (alloc_next_pc),
      .alloc_pred_i      (alloc_pred),
      .alloc_ready_o     (alloc_ready),
      .alloc_idx_o       (alloc_idx),
      .alloc_phase_o     (alloc_phase),
      .s2_valid_i        (s2_valid),
      .s2_idx_i          (s2_idx),
      .s2_pred_i         (s2_pred),
      .s2_meta_i         (s2_meta),
      .redirect_i        (redirect),
      .pd_summary_valid_i(pd_summary_valid),
      .pd_summary_idx_i  (pd_summary_idx),
      .pd_summary_i      (pd_summary),
      .fetch_valid_o     (fetch_valid),
      .fetch_block_o     (fetch_block),
      .fetch_ready_i     (fetch_ready),
      .restore_valid_o   (restore_valid),
      .restore_from_s2_o (restore_from_s2),
      .restore_hist_o    (restore_hist),
      .restore_ras_o     (restore_ras),
      .restore_bits_o    (restore_bits),
      .restore_act_o     (restore_act),
      .restore_ptr_o     (restore_ptr),
      .restore_loop_o    (restore_loop),
      .restore_pc_o      (restore_pc),
      .restore_end_o     (restore_end),
      .restore_taken_o   (restore_taken),
      .restore_empty_o   (restore_empty),
      .commit_valid_i    (commit_valid_i),
      .commit_idx_i      (commit_idx_i),
      .update_o          (update),
      .retire_valid_o    (retire_valid),
      .retire_ptr_o      (retire_ptr),
      .pc_rd_idx_i       (pc_rd_idx_i),
      .pc_rd_start_o     (pc_rd_start_o),
      .pc_rd_next_o      (pc_rd_next_o),
      .head_o            (ftq_head)
  );

  sq_fetch #(
      .Cfg      (Cfg),
      .tlb_req_t(tlb_req_t),
      .tlb_rsp_t(tlb_rsp_t),
      .axi_ar_t (axi_ar_t),
      .axi_r_t  (axi_r_t)
  ) u_fetch (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .fetch_valid_i         (fetch_valid),
      .fetch_block_i         (fetch_block),
      .fetch_ready_o         (fetch_ready),
      .redirect_i            (redirect),
      .ftq_head_i            (ftq_head),
      .f2_valid_o            (f2_valid),
      .f2_block_o            (f2_block),
      .f2_data_o             (f2_data),
      .f2_exc_o              (f2_exc),
      .f2_build_o            (f2_build),
      .f2_ppn_o              (f2_ppn),
      .f2_way_o              (f2_way),
      .f2_ready_i            (f2_ready),
      .uopc_enable_i         (uopc_enable),
      .pend_valid_i          (pend_valid),
      .pend_base_i           (pend_base),
      .pend_next_idx_i       (pend_next_idx),
      .pend_skip_i           (pend_skip),
      .f2_busy_i             (pd_valid),
      .older_busy_i          (inst_valid[0] || dec_valid[0]),
      .hit_ready_i           (hit_ready),
      .hit_valid_o           (hit_valid),
      .hit_lanes_o           (hit_lanes),
      .hit_uop_o             (hit_uop),
      .hit_summary_o         (hit_summary),
      .hit_redirect_o        (hit_redirect),
      .hit_trail_valid_o     (hit_trail_valid),
      .hit_trail_half_o      (hit_trail_half),
      .hit_skip_o            (hit_skip),
      .s2_pred_i             (s2_pred),
      .s2_next_pc_i          (redirect_arb.target),
      .last_valid_o          (last_valid),
      .last_idx_o            (last_idx),
      .last_fits_o           (last_fits),
      .last_cut_o            (last_cut),
      .last_redirect_o       (last_redirect),
      .rest_start_i          (uopc_rest),
      .rest_cancel_i         (uopc_keep),
      .rest_left_i           (rest_in_f2 && (pd_ready || rest_drop)),
      .rest_live_o           (rest_live),
      .rest_idx_o            (rest_idx),
      .rest_dead_o           (rest_dead),
      .fill_blk_valid_i      (pd_summary_valid_f2 && pd_build),
      .fill_blk_idx_i        (pd_block.ftq_idx),
      .fill_blk_pc_i         (pd_block.start_pc),
      .fill_blk_ppn_i        (pd_ppn),
      .fill_blk_way_i        (pd_way),
      .fill_blk_pend_i       (pd_pend),
      .fill_blk_edge_ok_i    (!pend_evicted_q && !evict_valid),
      .fill_blk_summary_i    (pd_summary_f2),
      .fill_blk_end_i        (pd_end),
      .fill_blk_trail_valid_i(pd_trail_valid),
      .fill_blk_trail_half_i (pd_trail_half),
      .fill_blk_count_i      (pd_count),
      .fill_row_valid_i      (dec_valid[0] && dec_ready),
      .fill_row_lanes_i      (dec_valid),
      .fill_row_uop_i        (dec_uop),
      .build_cancel_o        (build_cancel),
      .evict_valid_o         (evict_valid),
      .evict_set_o           (evict_set),
      .evict_way_o           (evict_way),
      .fence_i_i             (fence_i_i),
      .sfence_vma_i          (sfence_vma_i),
      .priv_i                (priv_i),
      .satp_mode_i           (satp_mode_i),
      .asid_i                (asid_i),
      .prefetch_enable_i     (prefetch_enable),
      .tlb_req_valid_o       (tlb_req_valid_o),
      .tlb_req_o             (tlb_req_o),
      .tlb_req_ready_i       (tlb_req_ready_i),
      .tlb_rsp_valid_i       (tlb_rsp_valid_i),
      .tlb_rsp_i             (tlb_rsp_i),
      .axi_ar_valid_o        (axi_ar_valid_o),
      .axi_ar_o              (axi_ar_o),
      .axi_ar_ready_i        (axi_ar_ready_i),
      .axi_r_valid_i         (axi_r_valid_i),
      .axi_r_i               (axi_r_i),
      .axi_r_ready_o         (axi_r_ready_o),
      .icache_miss_o         (icache_miss),
      .itlb_miss_o           (itlb_miss),
      .uopc_hit_o            (uopc_hit),
      .uopc_miss_o           (uopc_miss)
  );

  sq_f2_reg #(
      .Cfg(Cfg)
  ) u_f2_reg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (f2_valid),
      .in_block_i    (f2_block),
      .in_data_i     (f2_data),
      .in_exc_i      (f2_exc),
      .in_build_i    (f2_build),
      .in_ppn_i      (f2_ppn),
      .in_way_i      (f2_way),
      .in_ready_o    (f2_ready),
      .build_cancel_i(build_cancel),
      .evict_valid_i (evict_valid),
      .evict_set_i   (evict_set),
      .evict_way_i   (evict_way),
      .redirect_i    (redirect),
      .ftq_head_i    (ftq_head),
      .s2_live_i     (s2_live),
      .s2_override_i (s2_override),
      .s2_idx_i      (s2_idx),
      .s2_pred_i     (s2_pred),
      .out_valid_o   (pd_valid),
      .out_block_o   (pd_block),
      .out_data_o    (pd_data),
      .out_exc_o     (pd_exc),
      .out_build_o   (pd_build),
      .out_ppn_o     (pd_ppn),
      .out_way_o     (pd_way),
      .out_ready_i   (pd_ready || rest_drop)
  );

  sq_pd_align #(
      .Cfg(Cfg)
  ) u_pd_align (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .f2_valid_i        (pd_valid && !rest_drop),
      .f2_block_i        (pd_block),
      .f2_data_i         (pd_data),
      .f2_exc_i          (pd_exc),
      .f2_ready_o        (pd_ready),
      .redirect_i        (redirect),
      .ftq_head_i        (ftq_head),
      .pd_redirect_o     (pd_redirect_f2),
      .pd_summary_valid_o(pd_summary_valid_f2),
      .pd_summary_idx_o  (pd_summary_idx_f2),
      .pd_summary_o      (pd_summary_f2),
      .pd_pend_o         (pd_pend),
      .pd_end_o          (pd_end),
      .pd_trail_valid_o  (pd_trail_valid),
      .pd_trail_half_o   (pd_trail_half),
      .pd_count_o        (pd_count),
      .pend_valid_o      (pend_valid),
      .pend_base_o       (pend_base),
      .pend_next_idx_o   (pend_next_idx),
      .pend_skip_o       (pend_skip),
      .pend_set_i        (hit_valid && !hit_killed),
      .pend_set_idx_i    (f2_block.ftq_idx),
      .pend_set_base_i   (f2_block.start_pc[VaddrBits-1:PacketBits] + 1'b1),
      .pend_set_valid_i  (hit_trail_valid || hit_skip),
      .pend_set_half_i   (hit_trail_half),
      .pend_set_skip_i   (hit_skip),
      .pend_clear_i      (uopc_keep && last_cut),
      .inst_valid_o      (inst_valid),
      .inst_o            (inst),
      .inst_ready_i      (inst_ready)
  );

  sq_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inst_valid_i(inst_valid),
      .inst_i      (inst),
      .inst_ready_o(inst_ready),
      .redirect_i  (redirect),
      .ftq_head_i  (ftq_head),
      .uop_valid_o (dec_valid),
      .uop_o       (dec_uop),
      .uop_ready_i (dec_ready)
  );

  assign hit_killed = sq_squashes_block(redirect, f2_block.ftq_idx, ftq_head, Cfg.FtqEntries);

  // The rest of a block served in part from the micro-op cache goes through F2 without writing the
  // FTQ, because the hit's summary covers the whole block and the hit's check stands in for
  // pre-decode's. A back-end redirect that names the block drops the rest here (from the port,
  // which always wins).
  assign rest_in_f2 = rest_live && pd_valid && (pd_block.ftq_idx == rest_idx);
  assign rest_drop = rest_in_f2 &&
      (rest_dead || (redirect_valid_i && (redirect_i.ftq_idx == rest_idx)));

  // A block that takes a pending half from the previous cache line is built only when no eviction
  // came after that half was read, because its line is then tracked by the previous line's set.
  // Only a block that leaves F2 still headed for a fill proves that its own line, which holds the
  // next block's half, saw no eviction. A hit proves nothing, because an override may restore an
  // older half.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pend_evicted_q <= 1'b1;
    else if (evict_valid) pend_evicted_q <= 1'b1;
    else if (pd_summary_valid_f2) pend_evicted_q <= !pd_build;
  end

  // The FTQ takes the summary and pre-decode redirect from whichever path served the block
  always_comb begin
    pd_summary_valid = pd_summary_valid_f2 && !rest_in_f2;
    pd_summary_idx = pd_summary_idx_f2;
    pd_summary = pd_summary_f2;
    pd_redirect_base = pd_redirect_f2;
    pd_redirect_base.valid = pd_redirect_f2.valid && !rest_in_f2;
    if (hit_valid) begin
      pd_summary_valid = !hit_killed;
      pd_summary_idx = f2_block.ftq_idx;
      pd_summary = hit_summary;
      pd_redirect_base = hit_redirect;
    end
  end

  // A hit goes only with F2 to F4 empty, so it never meets an F4 row
  assign hit_row_valid = hit_valid ? hit_lanes : '0;

  sq_uopq #(
      .Cfg     (Cfg),
      .InWidth (DecodeWidth),
      .HitWidth(HitWidth)
  ) u_uopq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (dec_valid),
      .in_uop_i     (dec_uop),
      .in_ready_o   (dec_ready),
      .hit_valid_i  (hit_row_valid),
      .hit_uop_i    (hit_uop),
      .hit_ready_o  (hit_ready),
      .redirect_i   (redirect),
      .ftq_head_i   (ftq_head),
      .alloc_valid_i(alloc_valid && alloc_ready),
      .alloc_idx_i  (alloc_idx),
      .s2_valid_i   (s2_valid),
      .s2_idx_i     (s2_idx),
      .probe_idx_i  (last_idx),
      .probe_held_o (last_held),
      .trim_valid_i (uopc_keep && last_cut),
      .trim_end_i   (last_redirect.end_offset),
      .out_valid_o  (uop_valid_o),
      .out_uop_o    (uop_o),
      .out_ready_i  (uop_ready_i),
      .delivered_o  (uops_delivered)
  );

  // An override of the block that sits in the F2 register keeps it there with the final
  // prediction. An override of a micro-op cache hit that waits in the queue keeps the served
  // micro-ops: the queue cuts them at the end checked against the final prediction, or, when that
  // end lies past the served end, the rest of the block is fetched from the halfword after it. A
  // rest that a partial hit left waiting is cancelled or replaced. Every other override fetches
  // its block again. The queue cuts only when the checked end moved, because the instruction of a
  // stub line ends one halfword past its served end.
  //
  // These selects are built from S2's flops and the two redirects that outrank an override, not
  // from the arbiter's output, because the back-end redirect arrives late and the keep bit and the
  // pre-decode redirect register sit behind it. The arbiter ranks the back end, then pre-decode,
  // then the override.
  assign override_wins = s2_override && !redirect_valid_i && !pd_redirect_arb.valid;
  assign keep_ready = s2_override && last_valid && last_held && (last_idx == s2_idx);
  assign uopc_keep = override_wins && keep_ready;
  assign uopc_rest = uopc_keep && !last_fits;

  always_comb begin
    redirect = redirect_arb;
    redirect.keep = override_wins &&
        ((pd_valid && (pd_block.ftq_idx == s2_idx)) || keep_ready);
  end

  // Pre-decode redirect register. Pre-decode settles late in F2, so its redirect goes to the
  // arbiter one cycle later, while its block is in F3. A redirect of this cycle that squashes the
  // block also drops its pending pre-decode redirect.
  //
  // The valid bit has a flop of its own, which takes the kill and the late keep. The payload is
  // picked by the keep's S2 half alone. When that half is set but a back-end or pre-decode redirect
  // wins, the block of this cycle is younger than the one that redirect names, so its valid is
  // dropped and the payload is never read (a_pd_payload_unused).
  assign pd_redirect_killed = sq_squashes_block(
      redirect, pd_redirect_base.ftq_idx, ftq_head, Cfg.FtqEntries
  );
  assign pd_redirect = keep_ready ? last_redirect : pd_redirect_base;
  assign pd_redirect_valid = uopc_keep ? last_redirect.valid :
      (pd_redirect_base.valid && !pd_redirect_killed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_redirect_valid_q <= 1'b0;
      pd_from_hit_q <= 1'b0;
    end else begin
      pd_redirect_valid_q <= pd_redirect_valid;
      pd_from_hit_q <= hit_valid && !uopc_keep;
    end
  end

  always_ff @(posedge clk_i) begin
    pd_redirect_q <= pd_redirect;
  end

  // A micro-op cache hit is checked against S0's prediction, one cycle before its S2 result. When
  // S2 overrides that block in the cycle the check's redirect would go out, the override wins,
  // because the hit is then checked again against the final prediction (or fetched again).
  always_comb begin
    pd_redirect_arb = pd_redirect_q;
    pd_redirect_arb.valid = pd_redirect_valid_q &&
        !(pd_from_hit_q && s2_override && (s2_idx == pd_redirect_q.ftq_idx));
  end

  // Performance events
  always_comb begin
    perf = '0;
    perf.block_predicted = alloc_valid && alloc_ready;
    perf.redirect_backend = redirect.valid && (redirect.src == SqSrcBackend);
    perf.redirect_predecode = redirect.valid && (redirect.src == SqSrcPredecode);
    perf.redirect_override = redirect.valid && (redirect.src == SqSrcOverride);
    perf.uop_cache_hit = uopc_hit;
    perf.uop_cache_miss = uopc_miss;
    perf.icache_miss = icache_miss;
    perf.itlb_miss = itlb_miss;
    perf.update_drop = update_drop;
    perf.uops_delivered = uops_delivered;
    perf.sc_invert_right = sc_invert_right;
    perf.sc_invert_wrong = sc_invert_wrong;
    perf.loop_right = loop_right;
    perf.loop_wrong = loop_wrong;
    perf.loop_lost = loop_lost;
    perf.loop_desync = loop_desync;
  end

  sq_regs #(
      .Cfg      (Cfg),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (reg_req_valid_i),
      .req_i        (reg_req_i),
      .rsp_valid_o  (reg_rsp_valid_o),
      .rsp_o        (reg_rsp_o),
      .perf_i       (perf),
      .ubtb_enable_o(ubtb_enable),
      .btb_enable_o (btb_enable),
      .bim_enable_o (bim_enable),
      .tage_enable_o(tage_enable),
      .ras_enable_o (ras_enable),
      .ind_enable_o (ind_enable),
      .sc_enable_o  (sc_enable),
      .loop_enable_o(loop_enable),
      .uopc_enable_o(uopc_enable),
      .prefetch_enable_o(prefetch_enable)
  );

  // Port behaviour in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |->
      !axi_ar_valid_o && !axi_r_ready_o && !tlb_req_valid_o && !(|uop_valid_o) && !reg_rsp_valid_o)
  else $error("sq_ifu: a port is active during reset");

  a_one_summary_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit_valid |-> !pd_summary_valid_f2 && !pd_redirect_f2.valid)
  else $error("sq_ifu: micro-op cache hit in the cycle a block leaves F2");

  a_uop_lanes_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((uop_valid_o & (uop_valid_o + 1'b1)) == '0))
  else $error("sq_ifu: micro-op lanes are not packed from lane 0");

  // Redirect selects built from S2's flops against the arbiter's output
  a_keep_as_arbiter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (override_wins == (redirect_arb.valid && (redirect_arb.src == SqSrcOverride))) &&
      (!override_wins || (redirect_arb.ftq_idx == s2_idx)))
  else $error("sq_ifu: the override's rank differs from the arbiter's");

  a_pd_payload_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keep_ready && !uopc_keep |-> !pd_redirect_valid)
  else $error("sq_ifu: a live pre-decode redirect with the kept hit's payload");

  // Corner case of the test plan: both redirects and a refill beat in one cycle
  c_redirects_meet_refill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_valid_i && pd_redirect_valid_q && axi_r_valid_i && axi_r_ready_o);

endmodule
