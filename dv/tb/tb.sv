// Squall-IFU top-level testbench
`ifdef SQ_SMALL
`define SQ_TB_DUT sq_ifu_small
`else
`define SQ_TB_DUT sq_ifu_large
`endif

module tb;
  import sq_pkg::*;
  import sq_tb_pkg::*;

`ifdef SQ_SMALL
  localparam sq_cfg_t Cfg = SqSmallCfg;
  typedef sq_axi_r_small_t axi_r_t;
`else
  localparam sq_cfg_t Cfg = SqLargeCfg;
  typedef sq_axi_r_large_t axi_r_t;
`endif
  localparam int unsigned DecodeWidth = Cfg.DecodeWidth;

  localparam logic [11:0] RegPerfCtrl = 12'h010;
  localparam logic [11:0] RegBlocks = 12'h100;
  localparam logic [11:0] RegRedirBackend = 12'h108;
  localparam logic [11:0] RegRedirPredecode = 12'h110;
  localparam logic [11:0] RegRedirOverride = 12'h118;
  localparam logic [11:0] RegUopcHit = 12'h120;
  localparam logic [11:0] RegUopcMiss = 12'h128;
  localparam logic [11:0] RegIcacheMiss = 12'h130;
  localparam logic [11:0] RegItlbMiss = 12'h138;
  localparam logic [11:0] RegUpdateDrop = 12'h140;
  localparam logic [11:0] RegUops = 12'h148;
  localparam logic [11:0] RegCycles = 12'h150;

  logic clk;
  logic rst_n;
  sq_vaddr_t boot_pc;
  logic [DecodeWidth-1:0] uop_valid;
  sq_uop_t [DecodeWidth-1:0] uop;
  logic uop_ready;
  logic redirect_valid;
  sq_be_redirect_t redirect;
  logic commit_valid;
  sq_ftq_idx_t commit_idx;
  sq_ftq_idx_t pc_rd_idx;
  sq_vaddr_t pc_rd_start;
  sq_vaddr_t pc_rd_next;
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
  logic reg_req_valid;
  sq_reg_req_t reg_req;
  logic reg_rsp_valid;
  sq_reg_rsp_t reg_rsp;
  longint unsigned axi_reads;
  longint unsigned axi_errors;
  longint unsigned tlb_requests;
  longint unsigned icache_misses;
  longint unsigned update_drops;
  longint unsigned final_blocks;
  longint unsigned final_hits;

  // Design under test
  `SQ_TB_DUT u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .boot_pc_i       (boot_pc),
      .uop_valid_o     (uop_valid),
      .uop_o           (uop),
      .uop_ready_i     (uop_ready),
      .redirect_valid_i(redirect_valid),
      .redirect_i      (redirect),
      .commit_valid_i  (commit_valid),
      .commit_idx_i    (commit_idx),
      .pc_rd_idx_i     (pc_rd_idx),
      .pc_rd_start_o   (pc_rd_start),
      .pc_rd_next_o    (pc_rd_next),
      .fence_i_i       (fence_i),
      .sfence_vma_i    (sfence_vma),
      .priv_i          (priv),
      .satp_mode_i     (satp_mode),
      .asid_i          (asid),
      .tlb_req_valid_o (tlb_req_valid),
      .tlb_req_o       (tlb_req),
      .tlb_req_ready_i (tlb_req_ready),
      .tlb_rsp_valid_i (tlb_rsp_valid),
      .tlb_rsp_i       (tlb_rsp),
      .axi_ar_valid_o  (axi_ar_valid),
      .axi_ar_o        (axi_ar),
      .axi_ar_ready_i  (axi_ar_ready),
      .axi_r_valid_i   (axi_r_valid),
      .axi_r_i         (axi_r),
      .axi_r_ready_o   (axi_r_ready),
      .reg_req_valid_i (reg_req_valid),
      .reg_req_i       (reg_req),
      .reg_rsp_valid_o (reg_rsp_valid),
      .reg_rsp_o       (reg_rsp)
  );

  // Outside devices
  sq_tb_backend #(
      .DecodeWidth(DecodeWidth),
      .FetchBytes (Cfg.FetchBytes),
      .FtqEntries (Cfg.FtqEntries)
  ) u_backend (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .boot_pc_o       (boot_pc),
      .uop_valid_i     (uop_valid),
      .uop_i           (uop),
      .uop_ready_o     (uop_ready),
      .redirect_valid_o(redirect_valid),
      .redirect_o      (redirect),
      .commit_valid_o  (commit_valid),
      .commit_idx_o    (commit_idx),
      .pc_rd_idx_o     (pc_rd_idx),
      .pc_rd_start_i   (pc_rd_start),
      .pc_rd_next_i    (pc_rd_next),
      .fence_i_o       (fence_i),
      .sfence_vma_o    (sfence_vma),
      .priv_o          (priv),
      .satp_mode_o     (satp_mode),
      .asid_o          (asid)
  );

  sq_tb_axi_mem #(
      .DataBits(Cfg.AxiDataBits),
      .axi_r_t (axi_r_t)
  ) u_axi_mem (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .axi_ar_valid_i(axi_ar_valid),
      .axi_ar_i      (axi_ar),
      .axi_ar_ready_o(axi_ar_ready),
      .axi_r_valid_o (axi_r_valid),
      .axi_r_o       (axi_r),
      .axi_r_ready_i (axi_r_ready),
      .reads_o       (axi_reads),
      .errors_o      (axi_errors)
  );

  sq_tb_walker u_walker (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .priv_i         (priv),
      .satp_mode_i    (satp_mode),
      .asid_i         (asid),
      .tlb_req_valid_i(tlb_req_valid),
      .tlb_req_i      (tlb_req),
      .tlb_req_ready_o(tlb_req_ready),
      .tlb_rsp_valid_o(tlb_rsp_valid),
      .tlb_rsp_o      (tlb_rsp),
      .requests_o     (tlb_requests)
  );

  sq_tb_regs u_regs (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .reg_req_valid_o(reg_req_valid),
      .reg_req_o      (reg_req),
      .reg_rsp_valid_i(reg_rsp_valid),
      .reg_rsp_i      (reg_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Hold reset for a few cycles, release it at a rising edge, and read ID in the first cycle after
  task automatic reset_and_boot(int unsigned cycles);
    logic [63:0] rdata;
    bit error;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    u_regs.access(1'b0, 12'h000, '0, rdata, error, 1'b1);
    if (rdata !== u_regs.id_value(Cfg.FetchBytes, DecodeWidth) || error) begin
      sq_tb_error($sformatf("ID read in the first cycle after reset gave %h error %0d", rdata, error
                  ));
    end
  endtask

  // Waits read plain variables, because a wait on a class member is evaluated before setup
  longint unsigned reset_at;
  longint unsigned max_cycles;

  task automatic reset_in_traffic();
    sq_tb_rng rng = new(64'h5e5e + 64'(knobs.seed));
    wait (u_backend.cycle >= reset_at);
    #(1 + rng.range(0, 3));
    $display("SQ-TB: reset asserted at cycle %0d with %0d AXI reads and %0d TLB requests done",
             u_backend.cycle, axi_reads, tlb_requests);
    reset_and_boot(2 + rng.range(0, 3));
  endtask

  function automatic string percent(longint unsigned part, longint unsigned whole);
    if (whole == 0) return "n/a";
    return $sformatf("%0.1f %%", 100.0 * real'(part) / real'(whole));
  endfunction

  function automatic string per_thousand(longint unsigned part, longint unsigned whole);
    if (whole == 0) return "n/a";
    return $sformatf("%0.2f", 1000.0 * real'(part) / real'(whole));
  endfunction

  // Counters after the run, frozen first so that they can be compared exactly
  task automatic check_counters();
    logic [63:0] value[12];
    logic [11:0] addr[12];
    string name[12];
    bit error;
    longint unsigned since_reset;
    addr = '{
        RegBlocks,
        RegRedirBackend,
        RegRedirPredecode,
        RegRedirOverride,
        RegUopcHit,
        RegUopcMiss,
        RegIcacheMiss,
        RegItlbMiss,
        RegUpdateDrop,
        RegUops,
        RegCycles,
        RegPerfCtrl
    };
    name = '{
        "BLOCKS",
        "REDIR_BACKEND",
        "REDIR_PREDECODE",
        "REDIR_OVERRIDE",
        "UOPC_HIT",
        "UOPC_MISS",
        "ICACHE_MISS",
        "ITLB_MISS",
        "UPDATE_DROP",
        "UOPS",
        "CYCLES",
        "PERF_CTRL"
    };
    u_regs.expect_write(RegPerfCtrl, 64'h2, 0);
    since_reset = u_backend.cycle - u_backend.reset_cycle;
    foreach (addr[i]) begin
      u_regs.read(addr[i], value[i], error);
      if (error) sq_tb_error($sformatf("%s read with error", name[i]));
      if (value[i][63:48] != 0) sq_tb_error($sformatf("%s has bits above 47 set", name[i]));
    end
    $display("SQ-TB: counters %s %0d, %s %0d, %s %0d, %s %0d, %s %0d, %s %0d", name[0], value[0],
             name[1], value[1], name[2], value[2], name[3], value[3], name[4], value[4], name[5],
             value[5]);
    $display("SQ-TB: counters %s %0d, %s %0d, %s %0d, %s %0d, %s %0d", name[6], value[6], name[7],
             value[7], name[8], value[8], name[9], value[9], name[10], value[10]);
    update_drops = value[8];
    final_blocks = value[0];
    final_hits = value[4];

    // Every program reruns code, so an enabled micro-op cache must serve some of it
    if (knobs.ctrl[6] && value[0] >= 1000 && value[4] == 0)
      sq_tb_error($sformatf(
                  "UOPC_HIT is 0 over %0d blocks with the micro-op cache enabled", value[0]));
    if (value[9] != u_backend.uop_transfers)
      sq_tb_error($sformatf("UOPS %0d, transfers seen %0d", value[9], u_backend.uop_transfers));
    if (value[1] != u_backend.redirects_sent)
      sq_tb_error($sformatf(
                  "REDIR_BACKEND %0d, redirects sent %0d", value[1], u_backend.redirects_sent));
    if (value[0] < u_backend.blocks_committed)
      sq_tb_error($sformatf(
                  "BLOCKS %0d below the %0d blocks committed", value[0], u_backend.blocks_committed
                  ));
    if (value[10] + 3 < since_reset || value[10] > since_reset + 3)
      sq_tb_error($sformatf("CYCLES %0d, cycles since reset %0d", value[10], since_reset));
    if (axi_reads != 0 && value[6] == 0) sq_tb_error("ICACHE_MISS is 0 after AXI reads");
    if (tlb_requests != 0 && value[7] == 0) sq_tb_error("ITLB_MISS is 0 after TLB requests");
    if (value[11] != 64'h2) sq_tb_error($sformatf("PERF_CTRL read %h after freeze", value[11]));
    icache_misses = value[6];

    // Clear while frozen: every counter reads 0
    u_regs.expect_write(RegPerfCtrl, 64'h3, 0);
    u_regs.expect_read(RegPerfCtrl, 64'h2, 0);
    foreach (addr[i]) begin
      if (i < 11) u_regs.expect_read(addr[i], 64'h0, 0);
    end
    u_regs.expect_write(RegPerfCtrl, 64'h0, 0);
    repeat (4) @(posedge clk);
    u_regs.read(RegCycles, value[10], error);
    if (value[10] == 0 || error) sq_tb_error("CYCLES does not count after unfreezing");
  endtask

  function automatic void report_penalty(string source, int samples[$], int unsigned limit);
    int sorted[$] = samples;
    if (sorted.size() == 0) begin
      $display("MEASURE redirect penalty, %s [%s]: no mispredict with the back end ready", source,
               knobs.make_target);
      return;
    end
    sorted.sort();
    $display(
        "MEASURE redirect penalty, %s [%s]: min %0d, median %0d, max %0d cycles over %0d %s %0d",
        source, knobs.make_target, sorted[0], sorted[sorted.size()/2], sorted[$], sorted.size(),
        "mispredicts, limit", limit);
  endfunction

  // uopc_penalty_max: every redirect target served by the micro-op cache is on the port within
  // the bound, and at least one such target was measured
  function automatic void bound_uopc_penalty();
    int unsigned bound;
    int over = 0;
    int worst = 0;
    if (!$value$plusargs("uopc_penalty_max=%d", bound)) return;
    if (!sq_tb_uopc_pkg::uopc_watched) begin
      sq_tb_error("uopc_penalty_max: the design has no micro-op cache to measure");
      return;
    end
    if (u_backend.penalties_uopc.size() == 0) begin
      sq_tb_error("uopc_penalty_max: no redirect target was served by the micro-op cache");
      return;
    end
    foreach (u_backend.penalties_uopc[i]) begin
      if (u_backend.penalties_uopc[i] > int'(bound)) over++;
      if (u_backend.penalties_uopc[i] > worst) worst = u_backend.penalties_uopc[i];
    end
    if (over != 0) begin
      sq_tb_error($sformatf(
                  "redirect penalty on a micro-op cache hit: %0d of %0d samples over %0d, worst %0d",
                  over, u_backend.penalties_uopc.size(), bound, worst));
    end
  endfunction

  // icache_penalty_max: every redirect target served by the instruction cache is on the port within
  // the bound, and at least one such target was measured
  function automatic void bound_icache_penalty();
    int unsigned bound;
    int over = 0;
    int worst = 0;
    if (!$value$plusargs("icache_penalty_max=%d", bound)) return;
    if (u_backend.penalties_icache.size() == 0) begin
      sq_tb_error("icache_penalty_max: no redirect target was served by the instruction cache");
      return;
    end
    foreach (u_backend.penalties_icache[i]) begin
      if (u_backend.penalties_icache[i] > int'(bound)) over++;
      if (u_backend.penalties_icache[i] > worst) worst = u_backend.penalties_icache[i];
    end
    if (over != 0) begin
      sq_tb_error($sformatf(
                  "redirect penalty on an instruction-cache hit: %0d of %0d samples over %0d, %s %0d",
                  over, u_backend.penalties_icache.size(), bound, "worst", worst));
    end
  endfunction

  // delivery_min_pct: the delivery window ran to its end and filled at least that share of the
  // decode width
  function automatic void bound_delivery();
    int unsigned bound;
    if (!$value$plusargs("delivery_min_pct=%d", bound)) return;
    if (knobs.delivery_after == 0 || !u_backend.delivery_started ||
        u_backend.cycle < u_backend.delivery_start + knobs.delivery_cycles) begin
      sq_tb_error("delivery_min_pct: no complete delivery window was measured");
      return;
    end
    if (100 * u_backend.delivery_count <
        longint'(bound) * longint'(knobs.delivery_cycles) * DecodeWidth) begin
      sq_tb_error($sformatf("delivery of %0d micro-ops in %0d cycles is below %0d %% of %0d",
                            u_backend.delivery_count, knobs.delivery_cycles, bound, DecodeWidth));
    end
  endfunction

  // uopc_hit_min_pct: counters sampled when the delivery window opens, so that the share of
  // blocks served by the micro-op cache leaves out the warm-up
  int unsigned uopc_hit_min_pct;
  bit share_wanted;
  bit share_sampling;
  bit share_sampled;
  logic [63:0] share_blocks_start;
  logic [63:0] share_hits_start;

  initial begin
    bit blocks_error;
    bit hits_error;
    share_sampling = 1'b0;
    share_sampled = 1'b0;
    share_wanted = $value$plusargs("uopc_hit_min_pct=%d", uopc_hit_min_pct);
    if (share_wanted) begin
      wait (u_backend.delivery_started);
      share_sampling = 1'b1;
      u_regs.read(RegBlocks, share_blocks_start, blocks_error);
      u_regs.read(RegUopcHit, share_hits_start, hits_error);
      if (blocks_error || hits_error) sq_tb_error("uopc_hit_min_pct: counter read with error");
      share_sampled  = 1'b1;
      share_sampling = 1'b0;
    end
  end

  // From the start of the delivery window to the end of the program, UOPC_HIT is at least the
  // given share of BLOCKS
  function automatic void bound_uopc_share();
    longint unsigned blocks;
    longint unsigned hits;
    if (!share_wanted) return;
    if (!knobs.ctrl[6]) begin
      sq_tb_error("uopc_hit_min_pct: the micro-op cache is disabled");
      return;
    end
    if (!share_sampled) begin
      sq_tb_error("uopc_hit_min_pct: the delivery window never opened");
      return;
    end
    blocks = final_blocks - share_blocks_start;
    hits   = final_hits - share_hits_start;
    $display("MEASURE micro-op cache share [%s]: UOPC_HIT %0d of BLOCKS %0d after %0d %s, %s",
             knobs.make_target, hits, blocks, knobs.delivery_after, "instructions",
             percent(hits, blocks));
    if (blocks == 0 || 100 * hits < longint'(uopc_hit_min_pct) * blocks) begin
      sq_tb_error($sformatf("micro-op cache served %0d of %0d blocks, below %0d %%", hits, blocks,
                            uopc_hit_min_pct));
    end
  endfunction

  // uopc_hit_wait_max: every block that hit the micro-op cache reaches the port within the bound
  // when the back end stayed ready and no redirect came since its lookup
  function automatic void bound_uopc_hit_wait();
    int unsigned bound;
    int sorted[$];
    if (!$value$plusargs("uopc_hit_wait_max=%d", bound)) return;
    if (u_backend.hit_waits.size() == 0) begin
      sq_tb_error("uopc_hit_wait_max: no micro-op cache hit was measured");
      return;
    end
    sorted = u_backend.hit_waits;
    sorted.sort();
    $display("MEASURE micro-op cache hit to port [%s]: min %0d, median %0d, max %0d cycles %s %0d",
             knobs.make_target, sorted[0], sorted[sorted.size()/2], sorted[$], "over",
             sorted.size());
    if (sorted[$] > int'(bound)) begin
      sq_tb_error($sformatf(
                  "a micro-op cache hit took %0d cycles to the port, bound %0d", sorted[$], bound));
    end
  endfunction

  // ret_mispredict_slack: back-end mispredicts of returns stay within the reference model's count
  // plus the slack, so a return-stack action that fetch failed to repair shows up
  function automatic void bound_return_mispredicts();
    int unsigned slack;
    longint unsigned reference;
    if (!$value$plusargs("ret_mispredict_slack=%d", slack)) return;
    reference = u_backend.ref_model.return_mispredicts();
    if (u_backend.ref_model.returns() == 0) begin
      sq_tb_error("ret_mispredict_slack: the program committed no return");
      return;
    end
    $display("SQ-TB: return mispredicts RTL %0d, reference %0d, slack %0d",
             u_backend.mispredicts_return, reference, slack);
    if (u_backend.mispredicts_return > reference + slack) begin
      sq_tb_error($sformatf("return mispredicts %0d exceed the reference model's %0d plus %0d",
                            u_backend.mispredicts_return, reference, slack));
    end
  endfunction

  task automatic report();
    int sorted[$];
    real ref_mpki;
    real gshare_mpki;
    real rtl_mpki;
    real rtl_return_mpki;
    real rtl_indirect_mpki;
    string program_name;
    string ratio;
    longint unsigned insns = u_backend.ref_model.insns();
    longint unsigned run_insns = u_backend.insns_checked - u_backend.insns_at_reset;
    string prefetch;
    $display(
        "SQ-TB: %0d instructions in %0d cycles (%0d micro-ops checked, %0d fused, %0d dropped)",
        u_backend.insns_checked, u_backend.cycle, u_backend.uops_checked, u_backend.fused,
        u_backend.uops_dropped);
    $display(
        "SQ-TB: redirects mispredict %0d, replay %0d, trap %0d, restart %0d; %0d faults, %0d %s",
        u_backend.redirects_by_kind[0], u_backend.redirects_by_kind[1],
        u_backend.redirects_by_kind[2], u_backend.redirects_by_kind[3], u_backend.faults_handled,
        u_backend.interrupts, "interrupts");
    $display(
        "SQ-TB: %0d fence.i, %0d sfence.vma, %0d AXI reads (%0d with errors), %0d TLB requests",
        u_backend.fences, u_backend.sfences, axi_reads, axi_errors, tlb_requests);
    if (u_backend.penalties.size() > 0) begin
      sorted = u_backend.penalties;
      sorted.sort();
      $display("MEASURE redirect penalty [%s]: min %0d, median %0d, max %0d cycles over %0d %s",
               knobs.make_target, sorted[0], sorted[sorted.size()/2], sorted[$], sorted.size(),
               "mispredicts with the back end ready");
    end
    if (sq_tb_uopc_pkg::uopc_watched) begin
      report_penalty("micro-op cache hit", u_backend.penalties_uopc, 4);
      report_penalty("instruction-cache hit", u_backend.penalties_icache, 8);
      $display("SQ-TB: %0d mispredict targets missed the instruction cache and are in neither",
               u_backend.penalties_refill);
    end
    bound_uopc_penalty();
    bound_icache_penalty();
    bound_uopc_share();
    bound_uopc_hit_wait();
    if (knobs.ctrl[7]) prefetch = "on";
    else prefetch = "off";
    $display("MEASURE demand misses [%s]: %0d in %0d instructions, %s per thousand, %s %s",
             knobs.make_target, icache_misses, run_insns, per_thousand(icache_misses, run_insns),
             "next-line prefetch", prefetch);
    if (knobs.delivery_after != 0) begin
      if (u_backend.delivery_started &&
          u_backend.cycle >= u_backend.delivery_start + knobs.delivery_cycles) begin
        $display("MEASURE delivery [%s]: %0d micro-ops in %0d cycles, %s of decode width %0d",
                 knobs.make_target, u_backend.delivery_count, knobs.delivery_cycles, percent(
                 u_backend.delivery_count, longint'(knobs.delivery_cycles) * DecodeWidth),
                 DecodeWidth);
      end else begin
        $display("MEASURE delivery [%s]: program ended before %0d cycles of the loop",
                 knobs.make_target, knobs.delivery_cycles);
      end
    end
    bound_delivery();
    if (insns != 0) begin
      rtl_mpki = 1000.0 * real'(u_backend.mispredicts_cond) / real'(insns);
      ref_mpki = u_backend.ref_model.cond_mpki();
      gshare_mpki = u_backend.gshare_model.cond_mpki();
      program_name = sq_ref_pkg::sq_ref_program_name(knobs.trace_file);
      if (!sq_ref_pkg::sq_ref_carries_ratio(program_name))
        ratio = "reported, does not carry the ratio";
      else if (gshare_mpki == 0.0) ratio = "no gshare mispredicts";
      else ratio = $sformatf("RTL to gshare %0.3f", rtl_mpki / gshare_mpki);
      $display(
          "MEASURE conditional MPKI [%s]: RTL %0.3f, reference %0.3f, gshare %0.3f (%0d %s); %s",
          knobs.make_target, rtl_mpki, ref_mpki, gshare_mpki, u_backend.ref_model.cond_branches(),
          "conditional branches", ratio);
      rtl_return_mpki   = 1000.0 * real'(u_backend.mispredicts_return) / real'(insns);
      rtl_indirect_mpki = 1000.0 * real'(u_backend.mispredicts_indirect) / real'(insns);
      $display(
          "MEASURE target MPKI [%s]: returns RTL %0.3f, reference %0.3f; %s %0.3f, %s %0.3f (%s)",
          knobs.make_target, rtl_return_mpki, u_backend.ref_model.return_mpki(), "indirect RTL",
          rtl_indirect_mpki, "reference", u_backend.ref_model.indirect_mpki(),
          $sformatf("%0d returns, %0d indirect jumps", u_backend.ref_model.returns(),
                    u_backend.ref_model.indirects()));
      $display("MEASURE update drops [%s]: UPDATE_DROP %0d over %0d committed blocks",
               knobs.make_target, update_drops, u_backend.blocks_committed);
    end
    bound_return_mispredicts();
    sq_tb_pred_pkg::final_report(knobs.make_target, knobs.ctrl, u_backend.redirects_sent);
  endtask

  initial begin
    // A real falling edge, so that every asynchronous reset fires before the first clock edge
    rst_n = 1'b1;
    sq_tb_setup();
    #1;
    reset_at   = knobs.reset_at;
    max_cycles = knobs.max_cycles;
    $display("SQ-TB: test %s build %s seed %0d: %0d trace instructions from %h to %h",
             knobs.test_name, knobs.build_name, knobs.seed, trace.insns.size(), trace.entry_pc,
             trace.end_pc);

    reset_and_boot(4);
    u_regs.check_map(Cfg.FetchBytes, DecodeWidth);
    if (knobs.reset_at != 0) reset_in_traffic();

    fork
      wait (u_backend.done);
      begin
        wait (u_backend.cycle >= max_cycles);
        $fatal(1, "SQ-TB: %0d cycles without reaching the end of the program", knobs.max_cycles);
      end
    join_any
    repeat (20) @(posedge clk);
    wait (!share_sampling);
    check_counters();
    report();
    sq_tb_cover_pkg::sq_tb_cover_check(knobs.make_target);
    if (error_count != 0) begin
      $error("SQ-TB: FAIL test %s with %0d errors", knobs.test_name, error_count);
      $fatal(1, "SQ-TB: test failed");
    end
    $display("SQ-TB: PASS test %s build %s seed %0d", knobs.test_name, knobs.build_name,
             knobs.seed);
    $finish;
  end

endmodule
