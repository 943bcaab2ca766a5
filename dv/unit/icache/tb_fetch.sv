// Unit testbench of sq_fetch: ITLB, instruction cache, MSHRs and AXI read master

module tb;
  import sq_pkg::*;

`ifdef SQ_SMALL
  localparam sq_cfg_t Cfg = SqSmallCfg;
  typedef sq_axi_r_small_t axi_r_t;
`else
  localparam sq_cfg_t Cfg = SqLargeCfg;
  typedef sq_axi_r_large_t axi_r_t;
`endif

  localparam int FetchBytes = Cfg.FetchBytes;
  localparam int FetchBits = FetchBytes * 8;
  localparam int Beats = 64 * 8 / Cfg.AxiDataBits;
  localparam int FtqEntries = Cfg.FtqEntries;
  localparam sq_vpn_t PmpDenyVpn = 36'h405;
  localparam int IcSetBits = $clog2(Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.IcacheLineBytes));
  localparam sq_vaddr_t BootPc = 48'h0000_0040_0100;

  // Clock and DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic fetch_valid;
  sq_fetch_block_t fetch_block;
  logic fetch_ready;
  sq_redirect_t redirect;
  sq_ftq_idx_t ftq_head;
  logic f2_valid;
  sq_fetch_block_t f2_block;
  logic [FetchBits-1:0] f2_data;
  sq_exc_e f2_exc;
  logic f2_ready;
  logic fence_i;
  logic sfence_vma;
  sq_priv_e priv;
  sq_satp_mode_e satp_mode;
  sq_asid_t asid;
  logic tlb_req_valid;
  sq_tlb_req_t tlb_req;
  logic tlb_req_ready;
  logic tlb_rsp_valid;
  sq_tlb_rsp_t tlb_rsp;
  logic axi_ar_valid;
  sq_axi_ar_t axi_ar;
  logic axi_ar_ready;
  logic axi_r_valid;
  axi_r_t axi_r;
  logic axi_r_ready;
  logic icache_miss;
  logic itlb_miss;
  logic prefetch_enable = 1'b1;

  sq_fetch #(
      .Cfg    (Cfg),
      .axi_r_t(axi_r_t)
  ) dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .fetch_valid_i         (fetch_valid),
      .fetch_block_i         (fetch_block),
      .fetch_ready_o         (fetch_ready),
      .redirect_i            (redirect),
      .ftq_head_i            (ftq_head),
      .f2_valid_o            (f2_valid),
      .f2_block_o            (f2_block),
      .f2_data_o             (f2_data),
      .f2_exc_o              (f2_exc),
      .f2_build_o            (),
      .f2_ppn_o              (),
      .f2_way_o              (),
      .f2_ready_i            (f2_ready),
      .uopc_enable_i         (1'b0),
      .pend_valid_i          (1'b0),
      .pend_base_i           ('0),
      .pend_next_idx_i       ('0),
      .pend_skip_i           (1'b0),
      .f2_busy_i             (1'b0),
      .older_busy_i          (1'b0),
      .hit_ready_i           (1'b0),
      .hit_valid_o           (),
      .hit_lanes_o           (),
      .hit_uop_o             (),
      .hit_summary_o         (),
      .hit_redirect_o        (),
      .hit_trail_valid_o     (),
      .hit_trail_half_o      (),
      .hit_skip_o            (),
      .s2_pred_i             ('0),
      .s2_next_pc_i          ('0),
      .last_valid_o          (),
      .last_idx_o            (),
      .last_fits_o           (),
      .last_cut_o            (),
      .last_redirect_o       (),
      .rest_start_i          (1'b0),
      .rest_cancel_i         (1'b0),
      .rest_left_i           (1'b0),
      .rest_live_o           (),
      .rest_idx_o            (),
      .rest_dead_o           (),
      .fill_blk_valid_i      (1'b0),
      .fill_blk_idx_i        ('0),
      .fill_blk_pc_i         ('0),
      .fill_blk_ppn_i        ('0),
      .fill_blk_way_i        ('0),
      .fill_blk_pend_i       (1'b0),
      .fill_blk_edge_ok_i    (1'b0),
      .fill_blk_summary_i    ('0),
      .fill_blk_end_i        ('0),
      .fill_blk_trail_valid_i(1'b0),
      .fill_blk_trail_half_i ('0),
      .fill_blk_count_i      ('0),
      .fill_row_valid_i      (1'b0),
      .fill_row_lanes_i      ('0),
      .fill_row_uop_i        ('0),
      .build_cancel_o        (),
      .evict_valid_o         (evict_valid),
      .evict_set_o           (evict_set),
      .evict_way_o           (),
      .fence_i_i             (fence_i),
      .sfence_vma_i          (sfence_vma),
      .priv_i                (priv),
      .satp_mode_i           (satp_mode),
      .asid_i                (asid),
      .prefetch_enable_i     (prefetch_enable),
      .tlb_req_valid_o       (tlb_req_valid),
      .tlb_req_o             (tlb_req),
      .tlb_req_ready_i       (tlb_req_ready),
      .tlb_rsp_valid_i       (tlb_rsp_valid),
      .tlb_rsp_i             (tlb_rsp),
      .axi_ar_valid_o        (axi_ar_valid),
      .axi_ar_o              (axi_ar),
      .axi_ar_ready_i        (axi_ar_ready),
      .axi_r_valid_i         (axi_r_valid),
      .axi_r_i               (axi_r),
      .axi_r_ready_o         (axi_r_ready),
      .icache_miss_o         (icache_miss),
      .itlb_miss_o           (itlb_miss),
      .uopc_hit_o            (),
      .uopc_miss_o           ()
  );

  // Random numbers, the same sequence in every simulator
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic int unsigned rnd(input int unsigned n);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return int'(rng_state % longint'(n));
  endfunction

  function automatic logic chance(input int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // Error count
  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= 20) begin
      $error("too many errors");
      $finish;
    end
  endtask

  // Memory image: every physical word is a hash of its address and the code version
  int mem_version = 0;

  function automatic logic [31:0] mem_word(input logic [55:0] addr, input int version);
    longint unsigned x;
    x = {8'h00, addr[55:2], 2'b00} ^ (longint'(version) * 64'h9e37_79b9_7f4a_7c15);
    x = x ^ (x >> 29);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    x = x ^ (x >> 32);
    return x[31:0];
  endfunction

  function automatic logic [FetchBits-1:0] mem_packet(input logic [55:0] addr, input int version);
    logic [FetchBits-1:0] data;
    logic [55:0] base;
    base = addr & ~56'(FetchBytes - 1);
    for (int w = 0; w < FetchBytes / 4; w++) data[w*32+:32] = mem_word(base + 56'(4 * w), version);
    return data;
  endfunction

  // Lines that answer with a bus error: the last line of every odd physical page
  function automatic logic bus_error_line(input logic [55:0] addr);
    return addr[11:6] == 6'h3f && addr[12];
  endfunction

  // Page tables of the walker model
  int pt_version = 0;

  function automatic sq_satp_mode_e effective_mode(input sq_priv_e p, input sq_satp_mode_e m);
    return (p == SqPrivM || m == SqSatpBare) ? SqSatpBare : m;
  endfunction

  function automatic sq_tlb_rsp_t walk(input sq_vpn_t vpn, input sq_satp_mode_e mode,
                                       input sq_priv_e p, input sq_asid_t a, input int pt);
    sq_tlb_rsp_t r;
    int page;
    r = '0;
    if (mode == SqSatpBare) begin
      r.ppn = PpnBits'(vpn);
      r.size = SqPage4K;
      r.x = 1'b1;
      r.pmp_x = p == SqPrivM || vpn != PmpDenyVpn;
      return r;
    end
    r.x = 1'b1;
    r.pmp_x = 1'b1;
    if (vpn[35:3] == 33'h80) begin
      // Eight 4 KiB pages at 0x400000: 1 loses execute on odd tables, 2 never has it, 3 and 4 are
      // user pages, 4 aliases page 1 in another set, 5 fails PMP, 6 and 7 fault in the walk.
      page = int'(vpn[2:0]);
      r.ppn = 44'h10000 + 44'(a) * 44'h40 + 44'(pt % 4) * 44'h8 + 44'(page == 4 ? 1 : page);
      r.size = SqPage4K;
      r.x = !(page == 2 || (page == 1 && pt[0]));
      r.u = page == 3 || page == 4;
      r.pmp_x = page != 5;
      r.page_fault = page == 6;
      r.access_fault = page == 7;
    end else if (vpn[35:2] == 34'h3_ff00_0000) begin
      // Sv39 upper half
      r.ppn  = 44'h20000 + 44'(a) * 44'h10 + 44'(vpn[1:0]);
      r.size = SqPage4K;
    end else if (vpn[35:11] == 25'h80) begin
      // 2 MiB user pages at 1 GiB; the low bits returned are junk on purpose
      r.ppn = 44'h100000 + (44'(a) * 4 + 44'(vpn[10:9]) + 44'(pt % 2) * 8) * 44'h200 + 44'h1a5;
      r.size = SqPage2M;
      r.u = 1'b1;
    end else if (vpn[35:19] == 17'h1) begin
      // Global 1 GiB pages at 2 GiB
      r.ppn = 44'h400_0000 + 44'(vpn[18]) * 44'h4_0000 + 44'h2_5a5a;
      r.size = SqPage1G;
      r.g = 1'b1;
    end else if (vpn[35:27] == 9'h1) begin
      // A 512 GiB page at 512 GiB, only reachable in Sv48
      r.ppn  = 44'h1800_0000 + 44'h123_4567;
      r.size = SqPage512G;
    end else begin
      r.page_fault = 1'b1;
    end
    return r;
  endfunction

  function automatic logic sv39_canonical(input sq_vaddr_t pc);
    return pc[47:38] == '0 || pc[47:38] == '1;
  endfunction

  // Expected fault and physical address of a block in the current context
  function automatic void expect_block(input sq_vaddr_t pc, output sq_exc_e exc,
                                       output logic [55:0] paddr);
    sq_satp_mode_e mode;
    sq_tlb_rsp_t r;
    logic [43:0] mask;
    logic [43:0] ppn;
    mode  = effective_mode(priv, satp_mode);
    exc   = SqExcNone;
    paddr = '0;
    if (mode == SqSatpSv39 && !sv39_canonical(pc)) begin
      exc = SqExcPageFault;
      return;
    end
    r = walk(pc[47:12], mode, priv, asid, pt_version);
    if (r.page_fault) exc = SqExcPageFault;
    else if (r.access_fault) exc = SqExcAccessFault;
    else if (mode != SqSatpBare && (!r.x || (priv == SqPrivU && !r.u) || (priv != SqPrivU && r.u)))
      exc = SqExcPageFault;
    else if (!r.pmp_x) exc = SqExcAccessFault;
    if (exc != SqExcNone) return;
    unique case (r.size)
      SqPage2M: mask = 44'h1ff;
      SqPage1G: mask = 44'h3_ffff;
      SqPage512G: mask = 44'h7ff_ffff;
      default: mask = '0;
    endcase
    ppn   = (r.ppn & ~mask) | (44'(pc[47:12]) & mask);
    paddr = {ppn, pc[11:0]};
    if (bus_error_line(paddr)) exc = SqExcAccessFault;
  endfunction

  // Knobs
  int src_prob = 80;
  int pc_mode = 0;
  sq_vaddr_t hot_pcs[$];
  sq_vaddr_t once_pcs[$];
  int f2_ready_prob = 75;
  int redirect_permille = 25;
  int change_permille = 3;
  int fence_permille = 2;
  int reset_permille = 0;
  int tlb_ready_prob = 70;
  int tlb_lat_min = 1;
  int tlb_lat_max = 12;
  int ar_ready_prob = 70;
  int axi_lat_min = 2;
  int axi_lat_max = 25;
  int r_prob = 80;
  logic fence_on_last_beat = 1'b0;
  logic [55:0] slow_line = '1;
  int slow_lat = 0;
  logic r_hold = 1'b0;

  // Requests from the directed sequences, taken by the environment at the next cycle
  logic req_fence = 1'b0;
  sq_redir_src_e req_redirect = SqSrcNone;
  logic req_change = 1'b0;
  sq_priv_e req_priv;
  sq_satp_mode_e req_satp;
  sq_asid_t req_asid;
  logic req_bump_pt;
  logic req_sfence;
  logic req_change_redirect;
  int req_reset = 0;

  // FTQ model
  logic src_valid = 1'b0;
  sq_fetch_block_t src_block;
  sq_ftq_idx_t next_idx;
  sq_ftq_idx_t head;
  logic delivered_any;
  logic halted;
  int halt_wait;
  sq_fetch_block_t expected[$];
  sq_vaddr_t refetch_pc;
  logic refetch_valid;
  logic boot_pending;
  longint last_progress;

  // Shared TLB model
  logic tlb_busy;
  longint tlb_due;
  sq_tlb_rsp_t tlb_answer;
  logic tlb_changed;
  sq_tlb_req_t tlb_log[$];

  // AXI model
  typedef struct {
    int id;
    logic [55:0] addr;
    int beat;
    int error_beat;
    longint ready;
    logic [3:0][FetchBits-1:0] data;
  } burst_t;

  burst_t bursts[$];
  logic [3:0] id_busy;
  logic r_driving;
  int r_id;
  int last_r_id;
  logic ar_wait_q;
  sq_axi_ar_t ar_q;
  logic [55:0] ar_log[$];
  logic evict_valid;
  logic [IcSetBits-1:0] evict_set;
  logic [IcSetBits-1:0] evict_log[$];

  // Coverage and statistics
  int n_delivered = 0;
  int n_data = 0;
  int n_page_fault = 0;
  int n_access_fault = 0;
  int n_bus_fault = 0;
  int n_noncanonical = 0;
  int n_redirect[4] = '{default: 0};
  int n_f1_kill = 0;
  int n_stale = 0;
  int n_fence = 0;
  int n_fence_last_beat = 0;
  int n_reset = 0;
  int n_ar = 0;
  int n_tlb_req = 0;
  int n_icache_miss = 0;
  int n_itlb_miss = 0;
  int n_interleave = 0;
  int n_out_of_order = 0;
  int n_f2_stall = 0;
  int max_bursts = 0;
  int n_accepted = 0;
  int n_beat_waits = 0;
  longint backend_redirect_cycle = -2;
  longint delivery_cycle = -1;
  sq_vaddr_t delivery_pc;
  longint beat_wait_cycle = -1;

  function automatic int age_of(input sq_ftq_idx_t idx, input sq_ftq_idx_t h);
    return (int'(idx) - int'(h) + FtqEntries) % FtqEntries;
  endfunction

  function automatic logic kills(input sq_redirect_t r, input sq_ftq_idx_t idx,
                                 input sq_ftq_idx_t h);
    if (!r.valid) return 1'b0;
    if (r.src == SqSrcOverride) return age_of(idx, h) >= age_of(r.ftq_idx, h);
    return age_of(idx, h) > age_of(r.ftq_idx, h);
  endfunction

  function automatic sq_ftq_idx_t idx_next(input sq_ftq_idx_t idx);
    return (int'(idx) == FtqEntries - 1) ? '0 : idx + 1'b1;
  endfunction

  // Block start PCs for the current context
  function automatic sq_vaddr_t page_offset();
    int lines[6] = '{0, 1, 2, 3, 62, 63};
    int line;
    line = chance(10) ? int'(rnd(64)) : lines[rnd(6)];
    return sq_vaddr_t'(line * 64 + int'(rnd(
        64 / FetchBytes
    )) * FetchBytes + int'(rnd(
        FetchBytes / 2
    )) * 2);
  endfunction

  function automatic sq_vaddr_t random_pc();
    sq_satp_mode_e mode;
    int r;
    mode = effective_mode(priv, satp_mode);
    r = int'(rnd(100));
    if (mode == SqSatpBare) begin
      if (r < 75) return 48'h40_0000 + sq_vaddr_t'(rnd(8)) * 48'h1000 + page_offset();
      if (r < 90) return 48'h8000_0000 + sq_vaddr_t'(rnd(3)) * 48'h1000 + page_offset();
      return 48'h7f00_0000_0000 + page_offset();
    end
    if (r < 40) return 48'h40_0000 + sq_vaddr_t'(rnd(8)) * 48'h1000 + page_offset();
    if (r < 50) return 48'hffc0_0000_0000 + sq_vaddr_t'(rnd(4)) * 48'h1000 + page_offset();
    if (r < 65)
      return 48'h4000_0000 + sq_vaddr_t'(rnd(
          4
      )) * 48'h20_0000 + sq_vaddr_t'(rnd(
          2
      )) * 48'h1f_f000 + page_offset();
    if (r < 78)
      return 48'h8000_0000 + sq_vaddr_t'(rnd(
          2
      )) * 48'h4000_0000 + sq_vaddr_t'(rnd(
          2
      )) * 48'h123_4000 + page_offset();
    if (r < 86) return 48'h80_0000_0000 + sq_vaddr_t'(rnd(2)) * 48'h10_0000 + page_offset();
    if (r < 92) return 48'h8000_0000_0000 + page_offset();
    return 48'h1000_0000 + page_offset();
  endfunction

  function automatic sq_fetch_block_t new_block(input sq_vaddr_t pc);
    sq_fetch_block_t b;
    logic [$bits(sq_pred_t)-1:0] pred;
    pred = $bits(sq_pred_t)'(rnd(1 << $bits(sq_pred_t)));
    b.ftq_idx = next_idx;
    b.start_pc = pc;
    b.next_pc = {16'(rnd(32'hffff)), rnd(32'hffff_fffe)};
    b.pred = sq_pred_t'(pred);
    return b;
  endfunction

  // Reset the models with the DUT
  task automatic reset_models();
    src_valid = 1'b0;
    next_idx = '0;
    head = '0;
    delivered_any = 1'b0;
    halted = 1'b0;
    halt_wait = 0;
    expected.delete();
    refetch_valid = 1'b0;
    boot_pending = 1'b1;
    tlb_busy = 1'b0;
    tlb_changed = 1'b0;
    bursts.delete();
    id_busy = '0;
    r_driving = 1'b0;
    last_r_id = -1;
    ar_wait_q = 1'b0;
    last_progress = cycle;
  endtask

  // Inputs for the coming clock edge
  sq_ftq_idx_t head_driven;
  logic change_now;

  task automatic drive_idle();
    fetch_valid = 1'b0;
    redirect = '0;
    fence_i = 1'b0;
    sfence_vma = 1'b0;
    f2_ready = 1'b0;
    tlb_req_ready = 1'b0;
    tlb_rsp_valid = 1'b0;
    axi_ar_ready = 1'b0;
    axi_r_valid = 1'b0;
  endtask

  task automatic drive();
    int r;
    burst_t b;
    int eligible[$];
    sq_priv_e old_priv;
    sq_satp_mode_e old_satp;
    sq_asid_t old_asid;
    logic [$bits(sq_tlb_rsp_t)-1:0] junk_rsp;
    logic [$bits(axi_r_t)-1:0] junk_r;
    drive_idle();
    change_now = 1'b0;
    old_priv   = priv;
    old_satp   = satp_mode;
    old_asid   = asid;

    if (req_reset > 0) begin
      rst_n = 1'b0;
      req_reset--;
      reset_models();
      if (req_reset == 0) n_reset++;
      return;
    end
    rst_n = 1'b1;

    // Context changes
    if (req_change) begin
      req_change = 1'b0;
      change_now = 1'b1;
      priv = req_priv;
      satp_mode = req_satp;
      asid = req_asid;
      if (req_bump_pt) pt_version++;
      sfence_vma = req_sfence;
      if (req_change_redirect) req_redirect = SqSrcBackend;
    end else if (rnd(1000) < change_permille && delivered_any) begin
      int p;
      change_now = 1'b1;
      p = int'(rnd(10));
      priv = p < 2 ? SqPrivM : (p < 8 ? SqPrivS : SqPrivU);
      r = int'(rnd(10));
      satp_mode = r < 2 ? SqSatpBare : (r < 6 ? SqSatpSv39 : SqSatpSv48);
      asid = sq_asid_t'(rnd(3));
      if (chance(40)) begin
        pt_version++;
        sfence_vma = 1'b1;
      end else begin
        sfence_vma = chance(30);
      end
      req_redirect = SqSrcBackend;
    end

    change_now = sfence_vma || priv != old_priv || satp_mode != old_satp || asid != old_asid;

    // fence.i, followed by the back end's redirect
    if (req_fence) begin
      req_fence = 1'b0;
      fence_i   = 1'b1;
    end else if (rnd(1000) < fence_permille && delivered_any && halt_wait == 0) begin
      fence_i   = 1'b1;
      halt_wait = 1 + int'(rnd(15));
    end

    if (rnd(1000) < reset_permille) req_reset = 2 + int'(rnd(4));

    // Redirects
    if (halt_wait > 0) begin
      halt_wait--;
      if (halt_wait == 0 && req_redirect == SqSrcNone) req_redirect = SqSrcBackend;
    end
    if (halted && halt_wait == 0) halt_wait = 1 + int'(rnd(6));
    if (req_redirect == SqSrcNone && rnd(1000) < redirect_permille && !boot_pending) begin
      r = int'(rnd(100));
      if (r < 35 && delivered_any) req_redirect = SqSrcBackend;
      else if (r < 55 && delivered_any) req_redirect = SqSrcPredecode;
      else req_redirect = SqSrcOverride;
    end
    if (req_redirect != SqSrcNone) begin
      redirect.valid = 1'b1;
      redirect.src = req_redirect;
      redirect.kind = sq_redir_kind_e'(rnd(4));
      redirect.offset = sq_offset_t'(rnd(16));
      redirect.taken = chance(50);
      redirect.target = random_pc();
      if (req_redirect == SqSrcOverride) begin
        if (expected.size() > 0 && (chance(60) || !src_valid))
          redirect.ftq_idx = expected[0].ftq_idx;
        else if (src_valid) redirect.ftq_idx = src_block.ftq_idx;
        else redirect.valid = 1'b0;
      end else begin
        if (!delivered_any) redirect.valid = 1'b0;
        redirect.ftq_idx = head;
      end
      req_redirect = SqSrcNone;
    end

    // FTQ offer
    if (!src_valid) begin
      if (boot_pending) begin
        src_block = new_block(BootPc);
        src_valid = 1'b1;
      end else if (refetch_valid) begin
        src_block = new_block(refetch_pc);
        src_valid = 1'b1;
        refetch_valid = 1'b0;
      end else if (pc_mode == 2) begin
        if (once_pcs.size() > 0) begin
          src_block = new_block(once_pcs.pop_front());
          src_valid = 1'b1;
        end
      end else if (chance(src_prob)) begin
        src_block = new_block(pc_mode == 1 ? hot_pcs[rnd(hot_pcs.size())] : random_pc());
        src_valid = 1'b1;
      end
    end
    fetch_valid = src_valid;
    fetch_block = src_block;
    ftq_head = head;
    head_driven = head;
    f2_ready = chance(f2_ready_prob);

    // Shared TLB
    tlb_req_ready = chance(tlb_ready_prob);
    if (tlb_busy && cycle >= tlb_due) begin
      tlb_rsp_valid = 1'b1;
      tlb_rsp = tlb_answer;
    end else begin
      junk_rsp = {rnd(32'hffff_ffff), rnd(32'hffff_ffff)};
      tlb_rsp  = sq_tlb_rsp_t'(junk_rsp);
    end

    // AXI
    axi_ar_ready = chance(ar_ready_prob);
    if (!r_driving && !r_hold && chance(r_prob)) begin
      for (int i = 0; i < bursts.size(); i++) if (bursts[i].ready <= cycle) eligible.push_back(i);
      if (eligible.size() > 0) begin
        r_id = eligible[rnd(eligible.size())];
        r_driving = 1'b1;
      end
    end
    if (r_driving) begin
      b = bursts[r_id];
      axi_r_valid = 1'b1;
      axi_r.id = AxiIdBits'(b.id);
      axi_r.data = b.data[b.beat];
      axi_r.resp = (b.beat == b.error_beat) ? 2'b10 : AxiRespOkay;
      axi_r.last = b.beat == Beats - 1;
    end else begin
      junk_r = {rnd(32'hffff_ffff), rnd(32'hffff_ffff)};
      axi_r  = axi_r_t'(junk_r);
    end
  endtask

  // fence.i on a last beat that the DUT takes in this cycle
  task automatic late_drive();
    if (rst_n && fence_on_last_beat && r_driving && axi_r_ready && !fence_i &&
        bursts[r_id].beat == Beats - 1) begin
      fence_on_last_beat = 1'b0;
      fence_i = 1'b1;
      n_fence_last_beat++;
    end
  endtask

  // Observe the transfers of the coming clock edge
  task automatic check_delivery();
    sq_fetch_block_t b;
    sq_exc_e exc;
    logic [55:0] paddr;
    if (expected.size() == 0) begin
      fail("F2 transfer with no block in flight");
      return;
    end
    b = expected.pop_front();
    n_delivered++;
    last_progress = cycle;
    delivery_cycle = cycle;
    delivery_pc = b.start_pc;
    if (f2_block !== b) fail($sformatf("F2 block %p, expected %p", f2_block, b));
    if (boot_pending && (b.ftq_idx != 0 || b.start_pc != BootPc))
      fail("first block after reset is not the boot block");
    boot_pending = 1'b0;
    expect_block(b.start_pc, exc, paddr);
    if (f2_exc !== exc) begin
      fail($sformatf(
           "pc %h: exception %s, expected %s (priv %s satp %s asid %0d pt %0d)",
           b.start_pc,
           f2_exc.name(),
           exc.name(),
           priv.name(),
           satp_mode.name(),
           asid,
           pt_version
           ));
    end else if (exc == SqExcNone) begin
      n_data++;
      if (f2_data !== mem_packet(paddr, mem_version))
        fail($sformatf("pc %h pa %h: wrong packet data", b.start_pc, paddr));
    end
    if (exc == SqExcPageFault) n_page_fault++;
    if (exc == SqExcAccessFault) n_access_fault++;
    if (exc == SqExcAccessFault && bus_error_line(paddr)) n_bus_fault++;
    if (exc == SqExcPageFault && effective_mode(
            priv, satp_mode
        ) == SqSatpSv39 && !sv39_canonical(
            b.start_pc
        ))
      n_noncanonical++;
    if (f2_exc != SqExcNone) begin
      if (expected.size() != 0) fail("block taken behind a faulting block");
      halted = 1'b1;
    end
    delivered_any = 1'b1;
    head = b.ftq_idx;
  endtask

  task automatic observe();
    logic accepted;
    logic halt_before;
    if (!rst_n) begin
      if (fetch_ready || f2_valid || tlb_req_valid || axi_ar_valid || axi_r_ready)
        fail("a port is active during reset");
      return;
    end

    // AR must hold while it waits
    if (ar_wait_q && (!axi_ar_valid || axi_ar !== ar_q)) fail("AR changed before it was accepted");
    ar_wait_q = axi_ar_valid && !axi_ar_ready;
    ar_q = axi_ar;

    if (f2_valid && !f2_ready) n_f2_stall++;
    halt_before = halted;
    // A block offered in the cycle of a redirect that kills it is dropped by F2
    if (f2_valid && f2_ready && !kills(redirect, f2_block.ftq_idx, head_driven)) check_delivery();

    // Redirect
    if (redirect.valid) begin
      n_redirect[redirect.src]++;
      if (redirect.src == SqSrcBackend) backend_redirect_cycle = cycle;
      for (int i = expected.size() - 1; i >= 0; i--) begin
        if (kills(redirect, expected[i].ftq_idx, head_driven)) begin
          if (i == 0) n_f1_kill++;
          if (redirect.src == SqSrcOverride && expected[i].ftq_idx == redirect.ftq_idx) begin
            refetch_pc = expected[i].start_pc;
            refetch_valid = 1'b1;
          end
          expected.delete(i);
        end
      end
      if (redirect.src == SqSrcOverride && src_valid && src_block.ftq_idx == redirect.ftq_idx) begin
        refetch_pc = src_block.start_pc;
        refetch_valid = 1'b1;
      end
      if (halt_before) halted = 1'b0;
    end

    // Block taken from the FTQ
    accepted = fetch_valid && fetch_ready;
    if (accepted) begin
      n_accepted++;
      if (halt_before) fail("block taken while fetch is halted after a fault");
      if (!kills(redirect, src_block.ftq_idx, head_driven)) expected.push_back(src_block);
      src_valid = 1'b0;
      next_idx  = idx_next(next_idx);
    end
    if (redirect.valid) begin
      src_valid = 1'b0;
      next_idx  = redirect.src == SqSrcOverride ? redirect.ftq_idx : idx_next(redirect.ftq_idx);
      if (redirect.src == SqSrcOverride && !refetch_valid) begin
        refetch_pc = random_pc();
        refetch_valid = 1'b1;
      end
    end

    // Shared TLB
    if ((tlb_req_valid || tlb_busy) && change_now) tlb_changed = 1'b1;
    if (tlb_rsp_valid) begin
      tlb_busy = 1'b0;
      if (tlb_changed) n_stale++;
      tlb_changed = 1'b0;
    end
    if (tlb_req_valid && tlb_req_ready) begin
      n_tlb_req++;
      if (tlb_busy) fail("second TLB request while one is outstanding");
      if (tlb_req.mode == SqSatpSv39 && !(tlb_req.vpn[35:26] == '0 || tlb_req.vpn[35:26] == '1))
        fail("TLB request for a non-canonical Sv39 address");
      tlb_busy = 1'b1;
      tlb_answer = walk(tlb_req.vpn, tlb_req.mode, tlb_req.priv, tlb_req.asid, pt_version);
      tlb_due = cycle + tlb_lat_min + rnd(tlb_lat_max - tlb_lat_min + 1);
      tlb_log.push_back(tlb_req);
    end

    // Every allocation, demand or prefetch, reports the set that it replaces
    if (evict_valid) evict_log.push_back(evict_set);

    // AXI address
    if (axi_ar_valid && axi_ar_ready) begin
      burst_t b;
      n_ar++;
      if (id_busy[axi_ar.id]) fail($sformatf("AR reuses busy ID %0d", axi_ar.id));
      if (axi_ar.len != 8'(Beats - 1) || axi_ar.size != 3'($clog2(
              Cfg.AxiDataBits / 8
          )) || axi_ar.burst != AxiBurstIncr || axi_ar.addr[5:0] != 6'h0)
        fail($sformatf("bad AR %p", axi_ar));
      b.id = int'(axi_ar.id);
      b.addr = axi_ar.addr;
      b.beat = 0;
      b.error_beat = bus_error_line(axi_ar.addr) ? int'(axi_ar.addr[13]) * (Beats - 1) : -1;
      b.ready = cycle + axi_lat_min + rnd(axi_lat_max - axi_lat_min + 1);
      if (axi_ar.addr == slow_line) b.ready = cycle + slow_lat;
      ar_log.push_back(axi_ar.addr);
      for (int i = 0; i < Beats; i++)
      b.data[i] = mem_packet(axi_ar.addr + 56'(i * FetchBytes), mem_version);
      for (int i = Beats; i < 4; i++) b.data[i] = '0;
      id_busy[axi_ar.id] = 1'b1;
      bursts.push_back(b);
      if (bursts.size() > max_bursts) max_bursts = bursts.size();
    end

    // AXI data; the cycle after a back-end redirect reads the target and takes no beat
    if (r_driving && cycle == backend_redirect_cycle + 1) begin
      if (axi_r_ready) fail("R beat taken in the cycle after a back-end redirect");
      n_beat_waits++;
      beat_wait_cycle = cycle;
    end
    if (r_driving && axi_r_ready) begin
      burst_t b;
      b = bursts[r_id];
      if (last_r_id >= 0 && last_r_id != b.id && id_busy[last_r_id]) n_interleave++;
      last_r_id = b.id;
      b.beat++;
      if (b.beat == Beats) begin
        if (r_id != 0) n_out_of_order++;
        id_busy[b.id] = 1'b0;
        bursts.delete(r_id);
      end else begin
        bursts[r_id] = b;
      end
      r_driving = 1'b0;
    end

    // Events
    if (fence_i) begin
      n_fence++;
      mem_version++;
    end
    if (icache_miss) n_icache_miss++;
    if (itlb_miss) n_itlb_miss++;

    if (expected.size() == 0 && !(src_valid && !halted)) last_progress = cycle;
    if (cycle - last_progress > 5000) begin
      fail("no progress for 5000 cycles");
      last_progress = cycle;
    end
  endtask

  logic trace = 1'b0;

  always @(negedge clk) begin
    drive();
    if (trace)
      $display(
          {
            "%0d: rst %b fv %b fr %b idx %0d pc %h | f1 %b st %0d | f2v %b f2r %b | ",
            "tlbq %b rsp %b | ar %b %b r %b %b | fence %b redir %b"
          },
          cycle,
          rst_n,
          fetch_valid,
          fetch_ready,
          fetch_block.ftq_idx,
          fetch_block.start_pc,
          dut.f1_valid_q,
          dut.f1_state_q,
          f2_valid,
          f2_ready,
          tlb_req_valid,
          tlb_rsp_valid,
          axi_ar_valid,
          axi_ar_ready,
          axi_r_valid,
          axi_r_ready,
          fence_i,
          redirect.valid
      );
    #1;
    late_drive();
    #1;
    observe();
    cycle++;
  end

  // Directed sequences
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  task automatic wait_idle();
    int t;
    t = 0;
    while ((expected.size() != 0 || src_valid || halted || halt_wait != 0) && t < 5000) begin
      wait_cycles(1);
      t++;
    end
    if (t == 5000) fail("pipeline did not drain");
  endtask

  task automatic quiet();
    redirect_permille = 0;
    change_permille = 0;
    fence_permille = 0;
    reset_permille = 0;
    pc_mode = 2;
    wait_idle();
  endtask

  task automatic set_context(input sq_priv_e p, input sq_satp_mode_e m, input sq_asid_t a,
                             input logic bump, input logic flush, input logic with_redirect);
    req_priv = p;
    req_satp = m;
    req_asid = a;
    req_bump_pt = bump;
    req_sfence = flush;
    req_change_redirect = with_redirect;
    req_change = 1'b1;
    wait_cycles(2);
  endtask

  task automatic fetch_once(input sq_vaddr_t pc);
    int delivered_before;
    int t;
    delivered_before = n_delivered;
    once_pcs.push_back(pc);
    t = 0;
    while (n_delivered == delivered_before && t < 3000) begin
      wait_cycles(1);
      t++;
    end
    if (n_delivered == delivered_before) fail($sformatf("block at %h never delivered", pc));
    wait_idle();
  endtask

  task automatic wait_for(input string what, ref int counter, input int target);
    int t;
    t = 0;
    while (counter < target && t < 3000) begin
      wait_cycles(1);
      t++;
    end
    if (counter < target) fail($sformatf("timed out waiting for %s", what));
  endtask

  // Warm cache, F2 always ready: one block every cycle
  task automatic test_throughput();
    int accepted;
    quiet();
    set_context(SqPrivS, SqSatpSv39, 16'd1, 1'b0, 1'b1, 1'b1);
    hot_pcs.delete();
    for (int i = 0; i < 4; i++) hot_pcs.push_back(48'h40_0000 + sq_vaddr_t'(i * FetchBytes + 4));
    f2_ready_prob = 100;
    src_prob = 100;
    pc_mode = 1;
    wait_cycles(300);
    accepted = n_accepted;
    wait_cycles(500);
    if (n_accepted - accepted < 495)
      fail($sformatf("throughput %0d blocks in 500 cycles", n_accepted - accepted));
    $display("throughput: %0d blocks in 500 cycles", n_accepted - accepted);
    pc_mode = 2;
    f2_ready_prob = 75;
    src_prob = 80;
    wait_idle();
  endtask

  // An entry filled in machine mode or Bare must never serve a translated fetch
  task automatic test_context_tags();
    quiet();
    set_context(SqPrivM, SqSatpSv39, 16'd1, 1'b0, 1'b1, 1'b1);
    fetch_once(48'h40_5040);
    set_context(SqPrivS, SqSatpBare, 16'd1, 1'b0, 1'b0, 1'b1);
    fetch_once(48'h40_5040);
    set_context(SqPrivS, SqSatpSv39, 16'd1, 1'b0, 1'b0, 1'b1);
    fetch_once(48'h40_0040);
    set_context(SqPrivM, SqSatpSv39, 16'd1, 1'b0, 1'b0, 1'b1);
    fetch_once(48'h40_0040);
    set_context(SqPrivS, SqSatpSv48, 16'd2, 1'b0, 1'b0, 1'b1);
    fetch_once(48'h40_0040);
    fetch_once(48'h80_0000_1040);
    set_context(SqPrivU, SqSatpSv39, 16'd2, 1'b0, 1'b0, 1'b1);
    fetch_once(48'h80_0000_1040);
    fetch_once(48'h40_3040);
    fetch_once(48'h40_0040);
  endtask

  // fence.i with a refill in flight, and fence.i in the cycle of a last beat
  task automatic test_fence();
    int ar_before;
    quiet();
    set_context(SqPrivS, SqSatpSv39, 16'd1, 1'b0, 1'b1, 1'b1);
    axi_lat_min = 60;
    axi_lat_max = 60;
    ar_before   = n_ar;
    once_pcs.push_back(48'h40_0a80);
    wait_for("refill request", n_ar, ar_before + 1);
    wait_cycles(5);
    req_fence = 1'b1;
    wait_cycles(4);
    req_redirect = SqSrcBackend;
    wait_cycles(2);
    axi_lat_min = 2;
    axi_lat_max = 8;
    fetch_once(48'h40_0a80);

    for (int i = 0; i < 4; i++) begin
      ar_before   = n_ar;
      axi_lat_min = 10;
      axi_lat_max = 20;
      once_pcs.push_back(48'h40_0b00 + sq_vaddr_t'(i * 64));
      wait_for("refill request", n_ar, ar_before + 1);
      fence_on_last_beat = 1'b1;
      wait_for("fence.i on a last beat", n_fence_last_beat, i + 1);
      wait_cycles(3);
      req_redirect = SqSrcBackend;
      wait_cycles(2);
      wait_idle();
      fetch_once(48'h40_0b00 + sq_vaddr_t'(i * 64));
    end
    axi_lat_max = 25;
  endtask

  // fence.i and the back-end redirect that ends it in the same cycle: the next miss and its
  // prefetch are requested
  task automatic test_fence_with_redirect();
    int ar_before;
    quiet();
    set_context(SqPrivS, SqSatpSv39, 16'd1, 1'b0, 1'b1, 1'b1);
    fetch_once(48'h40_0d00);
    wait_bursts();
    ar_before = n_ar;
    req_fence = 1'b1;
    req_redirect = SqSrcBackend;
    wait_cycles(2);
    fetch_once(48'h40_0d00);
    wait_for("refill and prefetch after fence.i with its redirect", n_ar, ar_before + 2);
  endtask

  // Bus errors on the first and on the last beat of a line
  task automatic test_bus_error();
    int faults;
    quiet();
    set_context(SqPrivM, SqSatpSv39, 16'd1, 1'b0, 1'b0, 1'b1);
    faults = n_bus_fault;
    fetch_once(48'h40_1fc0);
    fetch_once(48'h40_3fd2);
    if (n_bus_fault != faults + 2) fail("bus error did not fault");
  endtask

  // A walk that returns across sfence.vma or an ASID change is dropped and asked again
  task automatic test_stale();
    int req_before;
    int stale_before;
    quiet();
    set_context(SqPrivS, SqSatpSv39, 16'd1, pt_version[0], 1'b1, 1'b1);
    tlb_lat_min  = 60;
    tlb_lat_max  = 60;
    req_before   = n_tlb_req;
    stale_before = n_stale;
    once_pcs.push_back(48'h40_1080);
    wait_for("TLB request", n_tlb_req, req_before + 1);
    wait_cycles(10);
    tlb_lat_min = 3;
    tlb_lat_max = 3;
    set_context(SqPrivS, SqSatpSv39, 16'd1, 1'b1, 1'b1, 1'b0);
    wait_idle();
    if (n_stale != stale_before + 1) fail("stale walk not seen");
    if (n_tlb_req < req_before + 2 || tlb_log[tlb_log.size()-1].vpn != 36'h401)
      fail("stale walk not asked again");
    fetch_once(48'h40_1100);

    set_context(SqPrivS, SqSatpSv39, 16'd1, 1'b0, 1'b1, 1'b1);
    tlb_lat_min = 50;
    tlb_lat_max = 50;
    req_before  = n_tlb_req;
    once_pcs.push_back(48'h40_0180);
    wait_for("TLB request", n_tlb_req, req_before + 1);
    wait_cycles(8);
    tlb_lat_min = 3;
    tlb_lat_max = 3;
    set_context(SqPrivS, SqSatpSv39, 16'd2, 1'b0, 1'b0, 1'b0);
    wait_idle();
    if (tlb_log[tlb_log.size()-1].asid != 16'd2 || tlb_log[tlb_log.size()-1].vpn != 36'h400)
      fail("walk not asked again with the new ASID");
    tlb_lat_min = 1;
    tlb_lat_max = 12;
  endtask

  // Reset with refills and a walk outstanding
  task automatic test_reset();
    int t;
    redirect_permille = 25;
    change_permille = 0;
    fence_permille = 0;
    pc_mode = 0;
    axi_lat_min = 20;
    axi_lat_max = 60;
    tlb_lat_min = 10;
    tlb_lat_max = 30;
    t = 0;
    while (!(bursts.size() >= 2 || (bursts.size() >= 1 && tlb_busy)) && t < 20000) begin
      wait_cycles(1);
      t++;
    end
    if (t == 20000) fail("no traffic to reset under");
    req_reset = 3;
    wait_cycles(4);
    axi_lat_min = 2;
    axi_lat_max = 25;
    tlb_lat_min = 1;
    tlb_lat_max = 12;
    wait_cycles(200);
  endtask

  task automatic random_phase(input int cycles, input int resets);
    redirect_permille = 25;
    change_permille = 3;
    fence_permille = 2;
    reset_permille = resets;
    pc_mode = 0;
    for (int i = 0; i < cycles / 1000; i++) begin
      f2_ready_prob = 40 + int'(rnd(61));
      src_prob = 30 + int'(rnd(71));
      ar_ready_prob = 20 + int'(rnd(81));
      r_prob = 30 + int'(rnd(71));
      tlb_ready_prob = 20 + int'(rnd(81));
      wait_cycles(1000);
    end
  endtask

  // Next-line prefetch. Expected requests follow the rule: a demand miss on line L, or the first
  // demand hit on a line that a prefetch filled, requests L+1 when it lies in the same page and is
  // neither present nor requested.
  function automatic int ar_count(input logic [55:0] line);
    int n;
    n = 0;
    foreach (ar_log[i]) if (ar_log[i] == line) n++;
    return n;
  endfunction

  task automatic wait_bursts();
    int t;
    t = 0;
    while ((bursts.size() != 0 || axi_ar_valid) && t < 3000) begin
      wait_cycles(1);
      t++;
    end
    if (t == 3000) fail("refills did not drain");
    wait_cycles(20);
  endtask

  task automatic flush_cache();
    wait_bursts();
    req_fence = 1'b1;
    wait_cycles(3);
    req_redirect = SqSrcBackend;
    wait_cycles(2);
    wait_idle();
    ar_log.delete();
    evict_log.delete();
  endtask

  task automatic expect_requests(input string what, input logic [55:0] lines[$]);
    if (ar_log.size() != lines.size()) begin
      fail($sformatf("%s: %0d line requests, expected %0d", what, ar_log.size(), lines.size()));
    end
    foreach (lines[i]) begin
      if (ar_count(lines[i]) != 1) begin
        fail($sformatf(
             "%s: line %h requested %0d times, expected once", what, lines[i], ar_count(lines[i])));
      end
    end
    // The set bits inside the page offset are the same in the virtual and the physical address
    if (evict_log.size() != lines.size()) begin
      fail($sformatf("%s: %0d evictions reported, expected %0d", what, evict_log.size(),
                     lines.size()));
    end
    foreach (lines[i]) begin
      int found;
      found = -1;
      foreach (evict_log[e]) begin
        if (found < 0 && evict_log[e][PageBits-7:0] == lines[i][PageBits-1:6]) found = e;
      end
      if (found < 0) fail($sformatf("%s: no eviction reported in the set of line %h", what, lines[i]));
      else evict_log.delete(found);
    end
  endtask

  task automatic test_prefetch();
    sq_exc_e exc;
    logic [55:0] paddr;
    logic [55:0] next_paddr;
    int misses;
    int delivered;
    quiet();
    set_context(SqPrivM, SqSatpBare, 16'd1, 1'b0, 1'b1, 1'b1);
    axi_lat_min = 4;
    axi_lat_max = 12;
    r_prob = 100;

    // A miss on the last line of a page requests nothing beyond it
    flush_cache();
    fetch_once(48'h40_2fc4);
    wait_bursts();
    expect_requests("miss on the last line of a page", '{56'h40_2fc0});

    // A miss starts the stream, and each first hit on a prefetched line extends it
    flush_cache();
    misses = n_icache_miss;
    fetch_once(48'h40_2e00);
    wait_bursts();
    fetch_once(48'h40_2e42);
    wait_bursts();
    fetch_once(48'h40_2e80);
    wait_bursts();
    fetch_once(48'h40_2e8c);
    wait_bursts();
    expect_requests("sequential lines", '{56'h40_2e00, 56'h40_2e40, 56'h40_2e80, 56'h40_2ec0});
    if (n_icache_miss != misses + 1) fail("prefetched lines missed");

    // The demand miss on L+1 meets the prefetch of L+1 in flight and waits on it
    flush_cache();
    misses = n_icache_miss;
    slow_line = 56'h40_2d40;
    slow_lat = 150;
    delivered = n_delivered;
    once_pcs.push_back(48'h40_2d00);
    once_pcs.push_back(48'h40_2d40);
    wait_for("both blocks", n_delivered, delivered + 2);
    wait_idle();
    wait_bursts();
    slow_line = '1;
    expect_requests("demand miss on a line being prefetched",
                    '{56'h40_2d00, 56'h40_2d40, 56'h40_2d80});
    if (n_icache_miss != misses + 2) fail("demand miss on a line in flight not counted");

    // fence.i discards the prefetch in flight; the line is fetched again with the new code
    flush_cache();
    slow_line = 56'h40_2b40;
    slow_lat  = 200;
    fetch_once(48'h40_2b00);
    wait_cycles(20);
    if (ar_count(56'h40_2b40) != 1) fail("prefetch before fence.i not requested");
    req_fence = 1'b1;
    wait_cycles(4);
    req_redirect = SqSrcBackend;
    wait_cycles(2);
    slow_line = '1;
    fetch_once(48'h40_2b40);
    wait_bursts();
    if (ar_count(56'h40_2b40) != 2) fail("line prefetched before fence.i not fetched again");

    // Inside a 2 MiB page the next line is requested across a 4 KiB boundary, and the last line
    // of the 2 MiB page requests nothing beyond it
    set_context(SqPrivU, SqSatpSv39, 16'd1, 1'b0, 1'b1, 1'b1);
    flush_cache();
    fetch_once(48'h4000_0fc0);
    wait_bursts();
    expect_block(48'h4000_0fc0, exc, paddr);
    expect_block(48'h4000_1000, exc, next_paddr);
    expect_requests("miss before a 4 KiB boundary of a 2 MiB page", '{paddr, next_paddr});
    flush_cache();
    fetch_once(48'h401f_ffc0);
    wait_bursts();
    expect_block(48'h401f_ffc0, exc, paddr);
    expect_requests("miss on the last line of a 2 MiB page", '{paddr});
    set_context(SqPrivM, SqSatpBare, 16'd1, 1'b0, 1'b1, 1'b1);

    // Disabled: a miss requests its own line only
    flush_cache();
    prefetch_enable = 1'b0;
    fetch_once(48'h40_2a00);
    wait_bursts();
    fetch_once(48'h40_2a40);
    wait_bursts();
    expect_requests("prefetch disabled", '{56'h40_2a00, 56'h40_2a40});
    prefetch_enable = 1'b1;

    axi_lat_min = 2;
    axi_lat_max = 25;
    r_prob = 80;
  endtask

  // A refill beat offered in the cycle after a back-end redirect, which would write the macro that
  // the target reads (the tag write of a first beat, or a data write into the target's bank), waits
  // for one cycle. The target hits and goes to F2 in cycle 2 after the redirect, and the refill
  // still installs its line. The line is a demand miss on the last line of a page, so that no
  // prefetch runs beside it, or the prefetch after a demand miss.
  task automatic meet_refill(input string what, input sq_vaddr_t target, input logic prefetch,
                             input sq_vaddr_t miss_pc, input int beat);
    logic [55:0] line;
    int first;
    int t;
    quiet();
    set_context(SqPrivM, SqSatpBare, 16'd1, 1'b0, 1'b1, 1'b1);
    f2_ready_prob = 100;
    r_prob = 100;
    axi_lat_min = 4;
    axi_lat_max = 12;
    line = prefetch ? 56'(miss_pc & ~48'h3f) + 56'h40 : 56'(miss_pc & ~48'h3f);
    flush_cache();

    // After the flush both lines take way 0, the lowest invalid way, of their own sets
    fetch_once(target);
    wait_bursts();
    slow_line = line;
    slow_lat  = 40;
    if (prefetch) fetch_once(miss_pc);
    else once_pcs.push_back(miss_pc);
    for (t = 0; t < 200; t++) begin
      if (ar_count(line) != 0) break;
      wait_cycles(1);
    end
    if (ar_count(line) == 0) fail($sformatf("%s: line %h not requested", what, line));
    r_hold = 1'b1;
    wait_cycles(slow_lat + 2);

    // Beat 0 is offered at step 2 - beat, the redirect at step 1 and the target at step 2
    first = 2 - beat;
    for (int step = (first < 1) ? first : 1; step <= 2; step++) begin
      if (step == first) r_hold = 1'b0;
      if (step == 1) req_redirect = SqSrcBackend;
      if (step == 2) once_pcs.push_back(target);
      wait_cycles(1);
    end
    wait_idle();
    if (beat_wait_cycle != backend_redirect_cycle + 1)
      fail($sformatf("%s: no beat offered in the target read cycle", what));
    if (delivery_pc != target || delivery_cycle != backend_redirect_cycle + 2) begin
      fail($sformatf(
           "%s: target %h went to F2 in cycle %0d after the redirect, expected 2",
           what,
           target,
           delivery_cycle - backend_redirect_cycle
           ));
    end

    // The refill that waited installs its line
    slow_line = '1;
    wait_bursts();
    fetch_once(sq_vaddr_t'(line) + 48'h24);
    if (ar_count(line) != 1) fail($sformatf("%s: line %h requested again", what, line));
    f2_ready_prob = 75;
    axi_lat_min = 2;
    axi_lat_max = 25;
    r_prob = 80;
  endtask

  task automatic test_redirect_meets_refill();
    meet_refill("demand refill, tag write", 48'h40_2e24, 1'b0, 48'h40_2fc4, 0);
    meet_refill("demand refill, data write", 48'h40_2e24, 1'b0, 48'h40_2fc4, Beats - 1);
    meet_refill("prefetch, tag write", 48'h40_2e24, 1'b1, 48'h40_2a04, 0);
    meet_refill("prefetch, data write", 48'h40_2e24, 1'b1, 48'h40_2a04, Beats - 1);
  endtask

  initial begin
    int cycles;
    int seed;
    int ar_before;
    int miss_before;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    if ($test$plusargs("trace")) trace = 1'b1;
    if ($value$plusargs("seed=%d", seed)) rng_state = rng_state ^ (longint'(seed) * 64'h9e37_79b9);
    priv = SqPrivS;
    satp_mode = SqSatpSv39;
    asid = 16'd1;
    rst_n = 1'b0;
    drive_idle();
    reset_models();
    req_reset = 4;
    wait_cycles(10);

    test_throughput();
    test_context_tags();
    test_fence();
    test_fence_with_redirect();
    test_bus_error();
    test_stale();
    test_prefetch();
    test_redirect_meets_refill();
    for (int i = 0; i < 4; i++) test_reset();
    random_phase(cycles, 0);

    // Without prefetch every request is a demand miss
    quiet();
    wait_bursts();
    prefetch_enable = 1'b0;
    ar_before = n_ar;
    miss_before = n_icache_miss;
    random_phase(cycles / 4, 0);
    quiet();
    wait_bursts();
    if (n_ar - ar_before > n_icache_miss - miss_before) fail("more refills than demand misses");
    prefetch_enable = 1'b1;
    for (int i = 0; i < 2; i++) test_reset();
    random_phase(cycles / 4, 1);
    quiet();
    wait_cycles(200);

    $display({"delivered %0d (data %0d, page faults %0d, access faults %0d, bus errors %0d, ",
              "%0d non-canonical)"}, n_delivered, n_data, n_page_fault, n_access_fault,
               n_bus_fault, n_noncanonical);
    $display("redirects backend %0d predecode %0d override %0d, F1 kills %0d",
             n_redirect[SqSrcBackend], n_redirect[SqSrcPredecode], n_redirect[SqSrcOverride],
             n_f1_kill);
    $display("AR %0d, max outstanding %0d, interleaved beats %0d, out-of-order ends %0d", n_ar,
             max_bursts, n_interleave, n_out_of_order);
    $display("I-cache misses %0d, ITLB misses %0d, TLB requests %0d, stale walks %0d",
             n_icache_miss, n_itlb_miss, n_tlb_req, n_stale);
    $display("fence.i %0d (on a last beat %0d), resets %0d, F2 stall cycles %0d", n_fence,
             n_fence_last_beat, n_reset, n_f2_stall);
    $display("R beats waiting in the cycle after a back-end redirect %0d", n_beat_waits);

    if (n_tlb_req > n_itlb_miss + n_stale) fail("more walks than ITLB misses and stale walks");
    if (n_data < 1000 || n_page_fault < 20 || n_access_fault < 20 || n_bus_fault < 5 ||
        n_noncanonical < 5 || n_f1_kill < 20 || n_stale < 3 || n_interleave < 10 ||
        n_out_of_order < 10 || max_bursts < 3 || n_fence_last_beat < 4 || n_reset < 6 ||
        n_f2_stall < 100 || n_beat_waits < 20)
      fail("coverage goal missed");
    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
