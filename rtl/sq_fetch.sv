// Fetch stages F0 and F1: translation and instruction cache access for one block per cycle.
// F0 takes a block from the FTQ, searches the ITLB and reads the cache arrays. F1 compares tags and
// hands the packet to F2. A block that cannot leave F1 (TLB miss, cache miss, blocked or stalled
// read) stays there and reads the arrays again, since SRAM data lasts only one cycle.
// The micro-op cache is read beside the instruction cache. A block that hits it skips F2 to F4 and
// goes to the micro-op queue from F1, once no older block is left in F2 to F4. When a back-end
// redirect target hits a line shorter than the block, or S2 lengthens a hit that the queue holds,
// the rest of that block enters F0 ahead of the FTQ.
module sq_fetch
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    parameter type tlb_req_t = sq_tlb_req_t,
    parameter type tlb_rsp_t = sq_tlb_rsp_t,
    parameter type axi_ar_t = sq_axi_ar_t,
    parameter type axi_r_t = sq_axi_r_large_t,
    localparam int unsigned FetchBits = Cfg.FetchBytes * 8,
    localparam int unsigned DecodeWidth = Cfg.DecodeWidth,
    localparam int unsigned HitWidth = 2 * Cfg.DecodeWidth,
    localparam int unsigned BaseBits = VaddrBits - $clog2(Cfg.FetchBytes),
    localparam int unsigned IcWayBits = $clog2(Cfg.IcacheWays),
    localparam int unsigned IcSetBits = $clog2(
        Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.IcacheLineBytes)
    )
) (
    input logic clk_i,
    input logic rst_ni,

    // Blocks from the FTQ
    input  logic            fetch_valid_i,
    input  sq_fetch_block_t fetch_block_i,
    output logic            fetch_ready_o,

    // Redirect broadcast and FTQ order
    input sq_redirect_t redirect_i,
    input sq_ftq_idx_t  ftq_head_i,

    // Packets to F2
    output logic                            f2_valid_o,
    output sq_fetch_block_t                 f2_block_o,
    output logic            [FetchBits-1:0] f2_data_o,
    output sq_exc_e                         f2_exc_o,
    output logic                            f2_build_o,
    output sq_ppn_t                         f2_ppn_o,
    output logic            [IcWayBits-1:0] f2_way_o,
    input  logic                            f2_ready_i,

    // Micro-op cache lookup and hits to the micro-op queue
    input  logic                           uopc_enable_i,
    input  logic                           pend_valid_i,
    input  logic            [BaseBits-1:0] pend_base_i,
    input  sq_ftq_idx_t                    pend_next_idx_i,
    input  logic                           pend_skip_i,
    input  logic                           f2_busy_i,
    input  logic                           older_busy_i,
    input  logic                           hit_ready_i,
    output logic                           hit_valid_o,
    output logic            [HitWidth-1:0] hit_lanes_o,
    output sq_uop_t         [HitWidth-1:0] hit_uop_o,
    output sq_pd_summary_t                 hit_summary_o,
    output sq_pd_redirect_t                hit_redirect_o,
    output logic                           hit_trail_valid_o,
    output logic            [        15:0] hit_trail_half_o,
    output logic                           hit_skip_o,
    input  sq_pred_t                       s2_pred_i,
    input  sq_vaddr_t                      s2_next_pc_i,
    output logic                           last_valid_o,
    output sq_ftq_idx_t                    last_idx_o,
    output logic                           last_fits_o,
    output logic                           last_cut_o,
    output sq_pd_redirect_t                last_redirect_o,

    // Rest of a lengthened hit: restarted or cancelled by an override that keeps the hit, tracked
    // until it leaves the F2 register
    input  logic        rest_start_i,
    input  logic        rest_cancel_i,
    input  logic        rest_left_i,
    output logic        rest_live_o,
    output sq_ftq_idx_t rest_idx_o,
    output logic        rest_dead_o,

    // Micro-op cache fill: blocks leaving F2 and rows leaving F4
    input logic                             fill_blk_valid_i,
    input sq_ftq_idx_t                      fill_blk_idx_i,
    input sq_vaddr_t                        fill_blk_pc_i,
    input sq_ppn_t                          fill_blk_ppn_i,
    input logic           [  IcWayBits-1:0] fill_blk_way_i,
    input logic                             fill_blk_pend_i,
    input logic                             fill_blk_edge_ok_i,
    input sq_pd_summary_t                   fill_blk_summary_i,
    input sq_hw_t                           fill_blk_end_i,
    input logic                             fill_blk_trail_valid_i,
    input logic           [           15:0] fill_blk_trail_half_i,
    input logic           [            4:0] fill_blk_count_i,
    input logic                             fill_row_valid_i,
    input logic           [DecodeWidth-1:0] fill_row_lanes_i,
    input sq_uop_t        [DecodeWidth-1:0] fill_row_uop_i,

    // Fill cancels for the F2 register
    output logic                 build_cancel_o,
    output logic                 evict_valid_o,
    output logic [IcSetBits-1:0] evict_set_o,
    output logic [IcWayBits-1:0] evict_way_o,

    // Fences, context and prefetch enable
    input logic fence_i_i,
    input logic sfence_vma_i,
    input sq_priv_e priv_i,
    input sq_satp_mode_e satp_mode_i,
    input sq_asid_t asid_i,
    input logic prefetch_enable_i,

    // Shared TLB
    output logic     tlb_req_valid_o,
    output tlb_req_t tlb_req_o,
    input  logic     tlb_req_ready_i,
    input  logic     tlb_rsp_valid_i,
    input  tlb_rsp_t tlb_rsp_i,

    // AXI4 read master
    output logic    axi_ar_valid_o,
    output axi_ar_t axi_ar_o,
    input  logic    axi_ar_ready_i,
    input  logic    axi_r_valid_i,
    input  axi_r_t  axi_r_i,
    output logic    axi_r_ready_o,

    // Events
    output logic icache_miss_o,
    output logic itlb_miss_o,
    output logic uopc_hit_o,
    output logic uopc_miss_o
);

  localparam int unsigned MshrIdBits = $clog2(Cfg.MshrCount);

  typedef enum logic [2:0] {
    F1Lookup = 3'd0,
    F1Reread = 3'd1,
    F1Miss   = 3'd2,
    F1Refill = 3'd3,
    F1Tlb    = 3'd4,
    F1Fault  = 3'd5
  } f1_state_e;

  // F1 registers
  logic run_q;
  logic halt_q;
  logic f1_valid_q;
  f1_state_e f1_state_q;
  sq_fetch_block_t f1_block_q;
  sq_fetch_block_t f1_block;
  logic f1_skip;
  sq_ppn_t f1_ppn_q;
  sq_page_size_e f1_size_q;
  sq_exc_e f1_exc_q;
  logic [MshrIdBits-1:0] f1_mshr_q;
  logic f1_new_q;
  logic f1_counted_q;
  logic f1_lookup_q;
  logic after_target_q;
  logic backend_target_q;
  logic f1_backend_q;

  // F0 input: the rest of a lengthened hit goes before the FTQ's next block
  logic rest_pending_q;
  sq_fetch_block_t rest_block_q;
  logic f0_valid;
  sq_fetch_block_t f0_block;

  assign f0_valid = rest_pending_q || fetch_valid_i;
  assign f0_block = rest_pending_q ? rest_block_q : fetch_block_i;

  // ITLB
  logic f1_in_tlb;
  sq_vaddr_t search_pc;
  logic search_hit;
  sq_ppn_t search_ppn;
  sq_exc_e search_exc;
  sq_page_size_e search_size;
  logic tlb_fault_valid;
  sq_exc_e tlb_fault_exc;

  assign f1_in_tlb = f1_valid_q && f1_state_q == F1Tlb;

  // A block waiting in F1 for its translation owns the search port, because F0 cannot take a
  // block behind it; the port is selected from registers to keep the search path short.
  assign search_pc = f1_in_tlb ? f1_block_q.start_pc : f0_block.start_pc;

  sq_itlb #(
      .Cfg      (Cfg),
      .tlb_req_t(tlb_req_t),
      .tlb_rsp_t(tlb_rsp_t)
  ) u_itlb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sfence_vma_i   (sfence_vma_i),
      .priv_i         (priv_i),
      .satp_mode_i    (satp_mode_i),
      .asid_i         (asid_i),
      .search_pc_i    (search_pc),
      .search_hit_o   (search_hit),
      .search_ppn_o   (search_ppn),
      .search_exc_o   (search_exc),
      .search_size_o  (search_size),
      .miss_valid_i   (f1_in_tlb && !search_hit),
      .miss_vpn_i     (f1_block_q.start_pc[VaddrBits-1:PageBits]),
      .fault_valid_o  (tlb_fault_valid),
      .fault_exc_o    (tlb_fault_exc),
      .tlb_req_valid_o(tlb_req_valid_o),
      .tlb_req_o      (tlb_req_o),
      .tlb_req_ready_i(tlb_req_ready_i),
      .tlb_rsp_valid_i(tlb_rsp_valid_i),
      .tlb_rsp_i      (tlb_rsp_i)
  );

  // Instruction cache. While F1 holds a hit for a stalled F2, refill beats wait, so that the
  // re-read cannot be blocked and the packet stays offered.
  logic rd_req;
  sq_vaddr_t rd_pc;
  logic f1_lookup;
  logic hit;
  logic unknown;
  logic miss_ack;
  logic [MshrIdBits-1:0] miss_id;
  logic done_valid;
  logic [MshrIdBits-1:0] done_id;
  logic done_error;
  logic backend_redirect;
  logic evict_demand;
  logic evict_prefetch;

  assign f1_lookup = f1_valid_q && f1_state_q == F1Lookup;
  assign backend_redirect = redirect_i.valid && redirect_i.src == SqSrcBackend;

  sq_icache #(
      .Cfg     (Cfg),
      .axi_ar_t(axi_ar_t),
      .axi_r_t (axi_r_t)
  ) u_icache (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rd_req_i          (rd_req),
      .rd_pc_i           (rd_pc),
      .lookup_i          (f1_lookup),
      .lookup_pc_i       (f1_block_q.start_pc),
      .lookup_ppn_i      (f1_ppn_q),
      .lookup_size_i     (f1_size_q),
      .hit_o             (hit),
      .unknown_o         (unknown),
      .data_o            (f2_data_o),
      .hit_way_o         (f2_way_o),
      .miss_i            (f1_valid_q && f1_state_q == F1Miss),
      .miss_ack_o        (miss_ack),
      .miss_id_o         (miss_id),
      .evict_valid_o     (evict_valid_o),
      .evict_set_o       (evict_set_o),
      .evict_way_o       (evict_way_o),
      .evict_demand_o    (evict_demand),
      .evict_prefetch_o  (evict_prefetch),
      .done_valid_o      (done_valid),
      .done_id_o         (done_id),
      .done_error_o      (done_error),
      .fence_i_i         (fence_i_i),
      .backend_redirect_i(backend_redirect),
      .refill_hold_i     (f1_lookup && !f2_ready_i),
      .prefetch_enable_i (prefetch_enable_i),
      .axi_ar_valid_o    (axi_ar_valid_o),
      .axi_ar_o          (axi_ar_o),
      .axi_ar_ready_i    (axi_ar_ready_i),
      .axi_r_valid_i     (axi_r_valid_i),
      .axi_r_i           (axi_r_i),
      .axi_r_ready_o     (axi_r_ready_o)
  );

  // Micro-op cache. A looked-up block that hits decides in F1 once F2 is empty, because the pending
  // half that its hit depends on is settled only then. A hit waits for F3, F4 and queue room. A
  // miss goes on to F2 at once. Were it to wait for F2 to empty, a redirect target's next block
  // would still be in F1 when S2 reports it, and an override would fetch it again.
  logic uopc_build;
  logic f0_lookup;
  logic uopc_rd;
  logic uopc_hit;
  logic uopc_known;
  logic uopc_wait;
  logic uopc_go;
  logic uopc_miss_go;
  logic uopc_fill_waiting;
  logic uopc_skip;
  logic uopc_skip_q;
  sq_fetch_block_t last_rest;
  logic uopc_partial;
  sq_fetch_block_t hit_rest;
  logic partial_go;

  // The block that enters F0 as a hit leaves F1 is looked up even though build mode ends only
  // with that cycle, else it would take the instruction-cache path once per pass of a loop
  assign f0_lookup = uopc_enable_i && !rest_pending_q && (!uopc_build || after_target_q || uopc_go);
  assign uopc_known = f1_lookup && f1_lookup_q;
  assign uopc_wait = uopc_known && (uopc_hit || uopc_skip_q);
  assign uopc_go = uopc_known && !f2_busy_i && uopc_hit && !older_busy_i && hit_ready_i;
  assign partial_go = uopc_go && uopc_partial;

  // Handshakes
  logic f1_offer;
  logic f1_go;
  logic f1_kill;
  logic f0_ready;
  logic f0_accept;
  logic f0_kill;
  logic fault_leaves;
  logic f1_rest_q;
  logic rest_named;
  logic rest_cancel;
  logic f0_squashed;
  logic f1_squashed;
  logic rest_squashed;

  // Blocks squashed by this cycle's redirect
  assign f0_squashed = sq_squashes_block(redirect_i, f0_block.ftq_idx, ftq_head_i, Cfg.FtqEntries);
  assign f1_squashed = sq_squashes_block(
      redirect_i, f1_block_q.ftq_idx, ftq_head_i, Cfg.FtqEntries
  );
  assign rest_squashed = sq_squashes_block(
      redirect_i, rest_block_q.ftq_idx, ftq_head_i, Cfg.FtqEntries
  );

  // The back end has seen only the served part of a lengthened hit, so a back-end redirect that
  // names the block removes its rest wherever it is
  assign rest_named = backend_redirect && (redirect_i.ftq_idx == rest_block_q.ftq_idx);
  assign rest_cancel = rest_cancel_i && (last_idx_o == rest_block_q.ftq_idx);

  assign f1_offer = f1_valid_q &&
      ((f1_state_q == F1Lookup && hit && !uopc_wait) || f1_state_q == F1Fault);
  assign f1_kill = f1_valid_q && (f1_squashed || (f1_rest_q && rest_named));

  // Ready ignores the redirect; a block taken in a redirect cycle is dropped below
  assign f1_go = f1_offer && f2_ready_i;
  assign f0_ready = run_q && !halt_q && (!f1_valid_q || (f1_go && f1_state_q != F1Fault) || uopc_go);
  // A hit that leaves a rest keeps the FTQ's next block out of F0 for that cycle, so that the rest
  // goes first
  assign fetch_ready_o = f0_ready && !rest_pending_q && !partial_go;
  assign f0_accept = f0_valid && f0_ready && !partial_go;
  assign f0_kill = f0_squashed || (rest_pending_q && (rest_named || rest_cancel));
  assign uopc_miss_go = f1_go && f1_state_q == F1Lookup && f1_lookup_q;

  // The offer does not wait for the kill: pre-decode's redirect is built from this handshake and
  // feeds the redirect arbiter, so gating it here would close a loop. F2 drops a killed block.
  assign f2_valid_o = f1_offer;
  assign f2_block_o = f1_block;
  assign f2_exc_o = f1_state_q == F1Fault ? f1_exc_q : SqExcNone;
  assign fault_leaves = f2_valid_o && !f1_kill && f2_ready_i && f1_state_q == F1Fault;

  // The block after a stub hit starts behind the second half of the edge instruction that the hit
  // served. Only the start changes, so the arrays read for its packet stay the same.
  assign f1_skip = pend_valid_i && pend_skip_i &&
      (f1_block_q.start_pc[VaddrBits-1:VaddrBits-BaseBits] == pend_base_i) &&
      (f1_block_q.start_pc[VaddrBits-BaseBits-1:0] == '0) &&
      (f1_block_q.ftq_idx == pend_next_idx_i);

  always_comb begin
    f1_block = f1_block_q;
    if (f1_skip) f1_block.start_pc[1] = 1'b1;
  end

  // Array read: the new block, or the block that stays in F1
  logic f1_reads;

  assign f1_reads = f1_valid_q && (f1_state_q == F1Reread ||
      (f1_state_q == F1Lookup && !f1_go && !uopc_go && (hit || unknown || uopc_wait)));
  assign rd_req = f0_accept || f1_reads;
  assign rd_pc = f1_reads ? f1_block_q.start_pc : f0_block.start_pc;
  assign uopc_rd = f1_reads ? (f1_lookup_q && !uopc_skip) : (f0_accept && f0_lookup);

  // A block that waits in F1 gives a re-read of the micro-op cache to a waiting fill, never two in
  // a row, and waits one more cycle. Otherwise a loop that hits on every block keeps the port busy
  // and the second line of a block that is being built never gets written.
  assign uopc_skip = f1_reads && uopc_wait && uopc_fill_waiting && !uopc_skip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) uopc_skip_q <= 1'b0;
    else uopc_skip_q <= uopc_skip;
  end

  // The micro-op cache read for either value of F2 ready, with and without fence.i, and the
  // eviction that a prefetch makes only while F1 does not hold a packet. The cache selects its
  // array ports with F2 ready and fence.i, which arrive late behind the back-end redirect.
  logic [1:0] case_reads;
  logic [1:0] case_accept;
  logic [1:0] case_req_open;
  logic [1:0] case_req_fence;
  sq_vaddr_t [1:0] case_pc;
  logic [1:0] case_evict;
  logic [1:0] case_fill_waiting;

  always_comb begin
    for (int ready = 0; ready < 2; ready++) begin
      logic go;
      go = f1_offer && (ready != 0);
      case_reads[ready] = f1_valid_q && (f1_state_q == F1Reread ||
          (f1_state_q == F1Lookup && !go && !uopc_go && (hit || unknown || uopc_wait)));
      case_accept[ready] = f0_valid && !partial_go && run_q && !halt_q &&
          (!f1_valid_q || (go && f1_state_q != F1Fault) || uopc_go);
      case_pc[ready] = case_reads[ready] ? f1_block_q.start_pc : f0_block.start_pc;
      case_req_fence[ready] = case_reads[ready] ? f1_lookup_q : (case_accept[ready] && f0_lookup);
      case_req_open[ready] = case_reads[ready] ?
          (f1_lookup_q && !(uopc_wait && case_fill_waiting[ready] && !uopc_skip_q)) :
          (case_accept[ready] && f0_lookup);
      case_evict[ready] = evict_demand || (evict_prefetch && !(f1_lookup && (ready == 0)));
    end
  end

  sq_uopc #(
      .Cfg(Cfg)
  ) u_uopc (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (uopc_enable_i),
      .rd_req_i          (uopc_rd),
      .rd_pc_i           (rd_pc),
      .f2_ready_i        (f2_ready_i),
      .rd_req_open_i     (case_req_open),
      .rd_req_fence_i    (case_req_fence),
      .rd_pc_case_i      (case_pc),
      .lookup_block_i    (f1_block),
      .lookup_ppn_i      (f1_ppn_q),
      .pend_valid_i      (pend_valid_i),
      .pend_base_i       (pend_base_i),
      .pend_next_idx_i   (pend_next_idx_i),
      .partial_ok_i      (f1_backend_q),
      .hit_o             (uopc_hit),
      .hit_partial_o     (uopc_partial),
      .hit_rest_o        (hit_rest),
      .hit_lanes_o       (hit_lanes_o),
      .hit_uop_o         (hit_uop_o),
      .hit_summary_o     (hit_summary_o),
      .hit_redirect_o    (hit_redirect_o),
      .hit_trail_valid_o (hit_trail_valid_o),
      .hit_trail_half_o  (hit_trail_half_o),
      .hit_skip_o        (hit_skip_o),
      .s2_pred_i         (s2_pred_i),
      .s2_next_pc_i      (s2_next_pc_i),
      .last_valid_o      (last_valid_o),
      .last_idx_o        (last_idx_o),
      .last_fits_o       (last_fits_o),
      .last_cut_o        (last_cut_o),
      .last_redirect_o   (last_redirect_o),
      .last_rest_o       (last_rest),
      .hit_taken_i       (uopc_go),
      .miss_taken_i      (uopc_miss_go),
      .build_o           (uopc_build),
      .blk_valid_i       (fill_blk_valid_i),
      .blk_idx_i         (fill_blk_idx_i),
      .blk_pc_i          (fill_blk_pc_i),
      .blk_ppn_i         (fill_blk_ppn_i),
      .blk_way_i         (fill_blk_way_i),
      .blk_pend_i        (fill_blk_pend_i),
      .blk_edge_ok_i     (fill_blk_edge_ok_i),
      .blk_summary_i     (fill_blk_summary_i),
      .blk_end_i         (fill_blk_end_i),
      .blk_trail_valid_i (fill_blk_trail_valid_i),
      .blk_trail_half_i  (fill_blk_trail_half_i),
      .blk_count_i       (fill_blk_count_i),
      .row_valid_i       (fill_row_valid_i),
      .row_lanes_i       (fill_row_lanes_i),
      .row_uop_i         (fill_row_uop_i),
      .redirect_i        (redirect_i),
      .ftq_head_i        (ftq_head_i),
      .fence_i_i         (fence_i_i),
      .backend_redirect_i(backend_redirect),
      .evict_valid_i     (evict_valid_o),
      .evict_set_i       (evict_set_o),
      .evict_way_i       (evict_way_o),
      .evict_open_i      (case_evict),
      .fill_blocked_o    (build_cancel_o),
      .fill_waiting_o    (uopc_fill_waiting),
      .fill_waiting_open_o(case_fill_waiting)
  );

  assign hit_valid_o = uopc_go;

  assign f2_build_o  = uopc_enable_i && f1_state_q == F1Lookup && !f1_rest_q;
  assign f2_ppn_o    = f1_ppn_q;

  // F1 state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      halt_q <= 1'b0;
      f1_valid_q <= 1'b0;
      f1_state_q <= F1Lookup;
      f1_exc_q <= SqExcNone;
      f1_mshr_q <= '0;
      f1_new_q <= 1'b0;
      f1_counted_q <= 1'b0;
      f1_lookup_q <= 1'b0;
      f1_rest_q <= 1'b0;
      f1_backend_q <= 1'b0;
      after_target_q <= 1'b1;
      backend_target_q <= 1'b0;
    end else begin
      run_q <= 1'b1;

      if (redirect_i.valid) after_target_q <= 1'b1;
      else if (f0_accept) after_target_q <= f0_block.pred.taken;

      if (backend_redirect) backend_target_q <= 1'b1;
      else if (f0_accept && !rest_pending_q) backend_target_q <= 1'b0;

      if (fault_leaves) halt_q <= 1'b1;
      else if (redirect_i.valid) halt_q <= 1'b0;

      f1_new_q <= 1'b0;

      if (f0_accept) begin
        f1_valid_q <= !f0_kill;
        f1_new_q <= 1'b1;
        f1_counted_q <= 1'b0;
        f1_lookup_q <= f0_lookup;
        f1_rest_q <= rest_pending_q;
        f1_backend_q <= backend_target_q && !rest_pending_q;
        f1_exc_q <= search_exc;
        if (!search_hit) f1_state_q <= F1Tlb;
        else if (search_exc != SqExcNone) f1_state_q <= F1Fault;
        else f1_state_q <= F1Lookup;
      end else if (f1_kill || f1_go || uopc_go) begin
        f1_valid_q <= 1'b0;
      end else if (f1_valid_q) begin
        unique case (f1_state_q)
          // A refill that ends in the lookup cycle sets its valid bit too late for this lookup,
          // and its MSHR is gone by the next cycle, so we look again instead of missing.
          F1Lookup: begin
            if (!hit && !unknown && !uopc_wait) begin
              if (done_valid) begin
                f1_state_q <= F1Reread;
              end else begin
                f1_state_q   <= F1Miss;
                f1_counted_q <= 1'b1;
              end
            end
          end
          F1Reread: f1_state_q <= F1Lookup;
          F1Miss: begin
            if (miss_ack) begin
              f1_mshr_q <= miss_id;
              if (done_valid && done_id == miss_id) begin
                f1_state_q <= done_error ? F1Fault : F1Reread;
                f1_exc_q   <= SqExcAccessFault;
              end else begin
                f1_state_q <= F1Refill;
              end
            end
          end
          F1Refill: begin
            if (done_valid && done_id == f1_mshr_q) begin
              f1_state_q <= done_error ? F1Fault : F1Reread;
              f1_exc_q   <= SqExcAccessFault;
            end
          end
          F1Tlb: begin
            if (search_hit) begin
              f1_exc_q   <= search_exc;
              f1_state_q <= search_exc != SqExcNone ? F1Fault : F1Reread;
            end else if (tlb_fault_valid) begin
              f1_exc_q   <= tlb_fault_exc;
              f1_state_q <= F1Fault;
            end
          end
          default:  ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f0_accept) begin
      f1_block_q <= f0_block;
      f1_ppn_q   <= search_ppn;
      f1_size_q  <= search_size;
    end else if (f1_in_tlb && search_hit) begin
      f1_ppn_q  <= search_ppn;
      f1_size_q <= search_size;
    end
  end

  // Rest of a hit. It waits for F0 and stays live until it leaves the F2 register. An override
  // that keeps the hit replaces a rest that still waits, or cancels it. A back-end redirect that
  // names the block while the rest moves from F1 to F2 marks it dead, and the F2 register drops it
  // in the next cycle.
  logic rest_live_q;
  logic rest_dead_q;
  logic rest_start_f1;

  assign rest_start_f1 = partial_go && !f1_kill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_pending_q <= 1'b0;
      rest_live_q <= 1'b0;
      rest_dead_q <= 1'b0;
    end else if (rest_start_i || rest_start_f1) begin
      rest_pending_q <= 1'b1;
      rest_live_q <= 1'b1;
      rest_dead_q <= 1'b0;
    end else begin
      if (f0_accept || rest_squashed || rest_named || rest_cancel) begin
        rest_pending_q <= 1'b0;
      end
      if (rest_left_i || rest_squashed || rest_cancel) begin
        rest_live_q <= 1'b0;
      end else if (rest_named) begin
        if (f1_go && f1_rest_q) rest_dead_q <= 1'b1;
        else rest_live_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rest_start_i) rest_block_q <= last_rest;
    else if (rest_start_f1) rest_block_q <= hit_rest;
  end

  assign rest_live_o = rest_live_q;
  assign rest_idx_o  = rest_block_q.ftq_idx;
  assign rest_dead_o = rest_dead_q;

  // Events
  assign icache_miss_o = f1_lookup && !hit && !unknown && !done_valid && !f1_counted_q;
  assign itlb_miss_o   = f1_in_tlb && f1_new_q;
  assign uopc_hit_o    = uopc_go && !f1_kill;
  assign uopc_miss_o   = uopc_miss_go && !f1_kill;

  // Assertions
  a_f2_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f2_valid_o && !f2_ready_i && !fence_i_i && !f1_kill |=> f2_valid_o || redirect_i.valid)
  else $error("%m: F2 offer withdrawn without a redirect");

  a_f2_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f2_valid_o && !f2_ready_i |=> !f2_valid_o || $stable(
      {f2_block_o, f2_exc_o}
  ))
  else $error("%m: F2 offer changed before it was taken");

  a_no_fetch_when_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_q |-> !fetch_ready_o)
  else $error("%m: block taken after a fault");

  a_fault_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f1_valid_q && f1_state_q == F1Fault |-> !fetch_ready_o)
  else $error("%m: block taken behind a faulting block");

  a_fault_has_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f2_valid_o && f1_state_q == F1Fault |-> f2_exc_o inside {SqExcPageFault, SqExcAccessFault})
  else $error("%m: fault without a cause");

  a_uopc_one_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(uopc_go && f1_go))
  else $error("%m: block leaves F1 to both F2 and the micro-op queue");

  a_uopc_skip_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uopc_skip_q |-> !uopc_go && !f1_go)
  else $error("%m: block left F1 after a skipped micro-op cache read");

  a_uopc_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) uopc_go |-> !f2_busy_i && !older_busy_i)
  else $error("%m: micro-op cache hit passes an older block");

  a_rest_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rest_pending_q |-> !fetch_ready_o)
  else $error("%m: FTQ block taken ahead of the rest of a hit");

  a_rest_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rest_start_i || rest_start_f1 |-> !rest_live_q || rest_pending_q)
  else $error("%m: rest of a hit started while another is in flight");

  a_rest_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f1_valid_q && f1_rest_q |-> !rest_pending_q && (rest_block_q.ftq_idx == f1_block_q.ftq_idx))
  else $error("%m: two rests of a hit in flight");

  a_rest_cancel_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rest_cancel && rest_live_q |-> rest_pending_q)
  else $error("%m: rest of a hit cancelled after it entered F1");

  a_rest_pending_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rest_pending_q |-> rest_live_q)
  else $error("%m: rest of a hit waits for F0 but is not live");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {fetch_ready_o, f2_valid_o, icache_miss_o, itlb_miss_o, f1_valid_q, uopc_go, rest_live_q}
  ))
  else $error("%m: unknown valid");

endmodule
