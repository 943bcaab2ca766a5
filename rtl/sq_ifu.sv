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
    input logic commit_valid_i,
    input sq_ftq_idx_t commit_idx_i,

    // FTQ PC read
    input  sq_ftq_idx_t pc_rd_idx_i,
    output sq_vaddr_t   pc_rd_start_o,
    output sq_vaddr_t   pc_rd_next_o,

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

  // Redirect broadcast and FTQ order
  sq_redirect_t redirect_arb;
  sq_redirect_t redirect;
  sq_ftq_idx_t ftq_head;

  // BPU to FTQ
  logic alloc_valid;
  logic alloc_ready;
  sq_ftq_idx_t alloc_idx;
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

  // F2 register to pre-decode
  logic pd_valid;
  logic pd_ready;
  sq_fetch_block_t pd_block;
  logic [FetchBits-1:0] pd_data;
  sq_exc_e pd_exc;

  // Pre-decode results
  sq_pd_redirect_t pd_redirect;
  sq_pd_redirect_t pd_redirect_q;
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

  // Register block controls and events
  logic ubtb_enable;
  logic btb_enable;
  logic bim_enable;
  logic tage_enable;
  logic ras_enable;
  logic ind_enable;
  logic uopc_enable;
  logic prefetch_enable;
  logic update_drop;
  logic icache_miss;
  logic itlb_miss;
  logic [4:0] uops_delivered;
  sq_perf_t perf;

  sq_bpu #(
      .Cfg(Cfg)
  ) u_bpu (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boot_pc_i          (boot_pc_i),
      .be_redirect_valid_i(redirect_valid_i),
      .be_redirect_i      (redirect_i),
      .pd_redirect_i      (pd_redirect_q),
      .redirect_o         (redirect_arb),
      .alloc_valid_o      (alloc_valid),
      .alloc_pc_o         (alloc_pc),
      .alloc_next_pc_o    (alloc_next_pc),
      .alloc_pred_o       (alloc_pred),
      .alloc_ready_i      (alloc_ready),
      .alloc_idx_i        (alloc_idx),
      .s2_valid_o         (s2_valid),
      .s2_idx_o           (s2_idx),
      .s2_pred_o          (s2_pred),
      .s2_meta_o          (s2_meta),
      .restore_valid_i    (restore_valid),
      .restore_from_s2_i  (restore_from_s2),
      .restore_hist_i     (restore_hist),
      .restore_ras_i      (restore_ras),
      .restore_bits_i     (restore_bits),
      .restore_act_i      (restore_act),
      .update_i           (update),
      .ubtb_enable_i      (ubtb_enable),
      .btb_enable_i       (btb_enable),
      .bim_enable_i       (bim_enable),
      .tage_enable_i      (tage_enable),
      .ras_enable_i       (ras_enable),
      .ind_enable_i       (ind_enable),
      .update_drop_o      (update_drop)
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
      .commit_valid_i    (commit_valid_i),
      .commit_idx_i      (commit_idx_i),
      .update_o          (update),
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
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fetch_valid_i  (fetch_valid),
      .fetch_block_i  (fetch_block),
      .fetch_ready_o  (fetch_ready),
      .redirect_i     (redirect),
      .ftq_head_i     (ftq_head),
      .f2_valid_o     (f2_valid),
      .f2_block_o     (f2_block),
      .f2_data_o      (f2_data),
      .f2_exc_o       (f2_exc),
      .f2_ready_i     (f2_ready),
      .fence_i_i      (fence_i_i),
      .sfence_vma_i   (sfence_vma_i),
      .priv_i         (priv_i),
      .satp_mode_i    (satp_mode_i),
      .asid_i         (asid_i),
      .prefetch_enable_i(prefetch_enable),
      .tlb_req_valid_o(tlb_req_valid_o),
      .tlb_req_o      (tlb_req_o),
      .tlb_req_ready_i(tlb_req_ready_i),
      .tlb_rsp_valid_i(tlb_rsp_valid_i),
      .tlb_rsp_i      (tlb_rsp_i),
      .axi_ar_valid_o (axi_ar_valid_o),
      .axi_ar_o       (axi_ar_o),
      .axi_ar_ready_i (axi_ar_ready_i),
      .axi_r_valid_i  (axi_r_valid_i),
      .axi_r_i        (axi_r_i),
      .axi_r_ready_o  (axi_r_ready_o),
      .icache_miss_o  (icache_miss),
      .itlb_miss_o    (itlb_miss)
  );

  sq_f2_reg #(
      .Cfg(Cfg)
  ) u_f2_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (f2_valid),
      .in_block_i (f2_block),
      .in_data_i  (f2_data),
      .in_exc_i   (f2_exc),
      .in_ready_o (f2_ready),
      .redirect_i (redirect),
      .ftq_head_i (ftq_head),
      .s2_valid_i (s2_valid),
      .s2_idx_i   (s2_idx),
      .s2_pred_i  (s2_pred),
      .out_valid_o(pd_valid),
      .out_block_o(pd_block),
      .out_data_o (pd_data),
      .out_exc_o  (pd_exc),
      .out_ready_i(pd_ready)
  );

  sq_pd_align #(
      .Cfg(Cfg)
  ) u_pd_align (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .f2_valid_i        (pd_valid),
      .f2_block_i        (pd_block),
      .f2_data_i         (pd_data),
      .f2_exc_i          (pd_exc),
      .f2_ready_o        (pd_ready),
      .redirect_i        (redirect),
      .ftq_head_i        (ftq_head),
      .pd_redirect_o     (pd_redirect),
      .pd_summary_valid_o(pd_summary_valid),
      .pd_summary_idx_o  (pd_summary_idx),
      .pd_summary_o      (pd_summary),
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

  sq_uopq #(
      .Cfg(Cfg)
  ) u_uopq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dec_valid),
      .in_uop_i   (dec_uop),
      .in_ready_o (dec_ready),
      .redirect_i (redirect),
      .ftq_head_i (ftq_head),
      .out_valid_o(uop_valid_o),
      .out_uop_o  (uop_o),
      .out_ready_i(uop_ready_i),
      .delivered_o(uops_delivered)
  );

  // An override of the block that sits in the F2 register keeps it there with the final
  // prediction; every other override fetches its block again.
  always_comb begin
    redirect = redirect_arb;
    redirect.keep = redirect_arb.valid && (redirect_arb.src == SqSrcOverride) && pd_valid &&
        (pd_block.ftq_idx == redirect_arb.ftq_idx);
  end

  // Pre-decode redirect register. Pre-decode settles late in F2, so its redirect goes to the
  // arbiter one cycle later, while its block is in F3. A redirect of this cycle that squashes the
  // block also drops its pending pre-decode redirect.
  assign pd_redirect_killed = sq_squashes_block(
      redirect, pd_redirect.ftq_idx, ftq_head, Cfg.FtqEntries
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_redirect_q <= '0;
    end else begin
      pd_redirect_q <= pd_redirect;
      pd_redirect_q.valid <= pd_redirect.valid && !pd_redirect_killed;
    end
  end

  // Performance events
  always_comb begin
    perf = '0;
    perf.block_predicted = alloc_valid && alloc_ready;
    perf.redirect_backend = redirect.valid && (redirect.src == SqSrcBackend);
    perf.redirect_predecode = redirect.valid && (redirect.src == SqSrcPredecode);
    perf.redirect_override = redirect.valid && (redirect.src == SqSrcOverride);
    perf.icache_miss = icache_miss;
    perf.itlb_miss = itlb_miss;
    perf.update_drop = update_drop;
    perf.uops_delivered = uops_delivered;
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
      .uopc_enable_o(uopc_enable),
      .prefetch_enable_o(prefetch_enable)
  );

  // Enables of the units that are not built yet
  logic unused_enables;
  assign unused_enables = uopc_enable;

  // Port behaviour in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |->
      !axi_ar_valid_o && !axi_r_ready_o && !tlb_req_valid_o && !(|uop_valid_o) && !reg_rsp_valid_o)
  else $error("sq_ifu: a port is active during reset");

  a_uop_lanes_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((uop_valid_o & (uop_valid_o + 1'b1)) == '0))
  else $error("sq_ifu: micro-op lanes are not packed from lane 0");

  // Corner case of the test plan: both redirects and a refill beat in one cycle
  c_redirects_meet_refill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      redirect_valid_i && pd_redirect_q.valid && axi_r_valid_i && axi_r_ready_o);

endmodule
