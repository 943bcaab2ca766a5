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
  localparam logic [11:0] RegScInvertRight = 12'h158;
  localparam logic [11:0] RegScInvertWrong = 12'h160;
  localparam logic [11:0] RegLoopRight = 12'h168;
  localparam logic [11:0] RegLoopWrong = 12'h170;
  localparam logic [11:0] RegLoopDesync = 12'h178;
  localparam logic [11:0] RegLoopLost = 12'h180;
  localparam int unsigned CounterCount = 18;
  localparam int unsigned PerfCtrlSlot = 11;
  localparam int unsigned FirstLpscSlot = 12;

  logic clk;
  logic rst_n;
  sq_vaddr_t boot_pc;
  logic [DecodeWidth-1:0] uop_valid;
  sq_uop_t [DecodeWidth-1:0] uop;
  logic uop_ready;
  logic redirect_valid;
  sq_be_redirect_t redirect;
  logic [CommitWidth-1:0] commit_valid;
  sq_ftq_idx_t commit_idx;
  sq_ftq_idx_t [CommitWidth-1:0] pc_rd_idx;
  sq_vaddr_t [CommitWidth-1:0] pc_rd_start;
  sq_vaddr_t [CommitWidth-1:0] pc_rd_next;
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
  longint unsigned lpsc_counters[6];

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
      .FtqEntries (Cfg.FtqEntries),
      .CommitLanes(CommitWidth),
      .PcReadLanes(CommitWidth)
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
      .asid_o          (asid),
      .tlb_req_valid_i (tlb_req_valid),
      .tlb_req_ready_i (tlb_req_ready),
      .tlb_req_i       (tlb_req),
      .tlb_rsp_valid_i (tlb_rsp_valid),
      .axi_ar_valid_i  (axi_ar_valid),
      .axi_ar_ready_i  (axi_ar_ready),
      .axi_ar_i        (axi_ar),
      .axi_r_valid_i   (axi_r_valid),
      .axi_r_ready_i   (axi_r_ready),
      .axi_r_id_i      (axi_r.id),
      .axi_r_last_i    (axi_r.last)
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

  // Unknown values on the handshake outputs; gate-level runs start from X and say so
  sq_tb_reset_check #(
      .DecodeWidth(DecodeWidth)
  ) u_reset_check (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .uop_valid_i    (uop_valid),
      .uop_i          (uop),
      .tlb_req_valid_i(tlb_req_valid),
      .tlb_req_i      (tlb_req),
      .axi_ar_valid_i (axi_ar_valid),
      .axi_ar_i       (axi_ar),
      .axi_r_ready_i  (axi_r_ready),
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
  longint unsigned ctrl_at;

  task automatic reset_in_traffic();
    sq_tb_rng rng = new(64'h5e5e + 64'(knobs.seed));
    wait (u_backend.cycle >= reset_at);
    #(1 + rng.range(0, 3));
    $display("SQ-TB: reset asserted at cycle %0d with %0d AXI reads and %0d TLB requests done",
             u_backend.cycle, axi_reads, tlb_requests);
    reset_and_boot(2 + rng.range(0, 3));
  endtask

  // ctrl_at: CTRL takes ctrl_to in the middle of the run
  task automatic change_ctrl_in_traffic();
    wait (u_backend.cycle >= ctrl_at);
    u_regs.change_ctrl(knobs.ctrl_to);
    $display("SQ-TB: CTRL written with %h at cycle %0d", knobs.ctrl_to, u_backend.cycle);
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
    logic [63:0] value[CounterCount];
    logic [11:0] addr[CounterCount];
    string name[CounterCount];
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
        RegPerfCtrl,
        RegScInvertRight,
        RegScInvertWrong,
        RegLoopRight,
        RegLoopWrong,
        RegLoopDesync,
        RegLoopLost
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
        "PERF_CTRL",
        "SC_INVERT_RIGHT",
        "SC_INVERT_WRONG",
        "LOOP_RIGHT",
        "LOOP_WRONG",
        "LOOP_DESYNC",
        "LOOP_LOST"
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
    foreach (lpsc_counters[i]) lpsc_counters[i] = value[FirstLpscSlot+i];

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
    if (value[PerfCtrlSlot] != 64'h2)
      sq_tb_error($sformatf("PERF_CTRL read %h after freeze", value[PerfCtrlSlot]));
    icache_misses = value[6];

    // Clear while frozen: every counter reads 0
    u_regs.expect_write(RegPerfCtrl, 64'h3, 0);
    u_regs.expect_read(RegPerfCtrl, 64'h2, 0);
    foreach (addr[i]) begin
      if (i != PerfCtrlSlot) u_regs.expect_read(addr[i], 64'h0, 0);
    end
    u_regs.expect_write(RegPerfCtrl, 64'h0, 0);
    repeat (4) @(posedge clk);
    u_regs.read(RegCycles, value[10], error);
    if (value[10] == 0 || error) sq_tb_error("CYCLES does not count after unfreezing");
  endtask

  function automatic void report_penalty(string source, int samples[$], string limit);
    int sorted[$] = samples;
    if (sorted.size() == 0) begin
      $display("MEASURE redirect penalty, %s [%s]: no back-end redirect", source,
               knobs.make_target);
      return;
    end
    sorted.sort();
    $display(
        "MEASURE redirect penalty, %s [%s]: min %0d, median %0d, max %0d cycles over %0d %s, %s",
        source, knobs.make_target, sorted[0], sorted[sorted.size()/2], sorted[$], sorted.size(),
        "back-end redirects", limit);
  endfunction

  // Every back-end redirect of the first two classes stays within its limit. The first few
  // over the limit of each class are printed as cases.
  function automatic void bound_penalties();
    int unsigned bound;
    int shown[2] = '{0, 0};
    foreach (u_backend.penalties_over[i]) begin
      automatic int uopc = int'(u_backend.over_uopc_class(i));
      if (shown[uopc] < 4) begin
        $display("SQ-TB: penalty case: %s",
                 u_backend.describe_penalty(u_backend.penalties_over[i]));
      end
      shown[uopc]++;
    end
    if (u_backend.penalties_over.size() != 0) begin
      sq_tb_limit_miss("penalty", $sformatf(
                       "%0d back-end redirects over the redirect penalty limit: %s",
                       u_backend.penalties_over.size(), u_backend.penalty_summary()));
    end

    // uopc_penalty_max also needs a target served by the micro-op cache
    if (!$value$plusargs("uopc_penalty_max=%d", bound)) return;
    if (!sq_tb_uopc_pkg::uopc_watched) begin
      sq_tb_error("uopc_penalty_max: the design has no micro-op cache to measure");
    end else if (u_backend.penalties_uopc.size() == 0) begin
      sq_tb_error("uopc_penalty_max: no redirect target was served by the micro-op cache");
    end
  endfunction

  // uopc_hit_min_pct and uopc_pd_redirect_max: counters sampled when the delivery window opens,
  // so that the warm-up is left out, and for the pre-decode redirects again when it closes
  int unsigned uopc_hit_min_pct;
  int unsigned uopc_pd_redirect_max;
  bit share_wanted;
  bit quiet_wanted;
  bit share_sampling;
  bit share_sampled;
  bit quiet_sampled;
  logic [63:0] share_blocks_start;
  logic [63:0] share_hits_start;
  logic [63:0] quiet_start;
  logic [63:0] quiet_end;
  longint unsigned quiet_end_cycle;

  initial begin
    bit blocks_error;
    bit hits_error;
    bit start_error;
    bit end_error;
    share_sampling = 1'b0;
    share_sampled = 1'b0;
    quiet_sampled = 1'b0;
    share_wanted = $value$plusargs("uopc_hit_min_pct=%d", uopc_hit_min_pct);
    quiet_wanted = $value$plusargs("uopc_pd_redirect_max=%d", uopc_pd_redirect_max);
    if (share_wanted || quiet_wanted) begin
      wait (u_backend.delivery_started);
      share_sampling = 1'b1;
      u_regs.read(RegBlocks, share_blocks_start, blocks_error);
      u_regs.read(RegUopcHit, share_hits_start, hits_error);
      u_regs.read(RegRedirPredecode, quiet_start, start_error);
      if (blocks_error || hits_error || start_error)
        sq_tb_error("delivery window: counter read with error");
      share_sampled = 1'b1;
      if (quiet_wanted) begin
        quiet_end_cycle = u_backend.delivery_start + knobs.delivery_cycles;
        wait (u_backend.cycle >= quiet_end_cycle || u_backend.ended);
        if (u_backend.cycle >= quiet_end_cycle) begin
          u_regs.read(RegRedirPredecode, quiet_end, end_error);
          if (end_error) sq_tb_error("uopc_pd_redirect_max: counter read with error");
          quiet_sampled = 1'b1;
        end
      end
      share_sampling = 1'b0;
    end
  end

  // uopc_pd_redirect_max: REDIR_PREDECODE over the delivery window of a loop served from the
  // micro-op cache
  function automatic void bound_predecode_redirects();
    longint unsigned redirects;
    if (!quiet_wanted) return;
    if (!knobs.ctrl[6]) begin
      sq_tb_error("uopc_pd_redirect_max: the micro-op cache is disabled");
      return;
    end
    if (!quiet_sampled) begin
      sq_tb_error("uopc_pd_redirect_max: the program ended before the delivery window closed");
      return;
    end
    redirects = quiet_end - quiet_start;
    $display("MEASURE pre-decode redirects in the delivery window [%s]: %0d in %0d cycles, %s %0d",
             knobs.make_target, redirects, knobs.delivery_cycles, "limit", uopc_pd_redirect_max);
    if (redirects > longint'(uopc_pd_redirect_max)) begin
      sq_tb_error($sformatf("%0d pre-decode redirects in the delivery window, limit %0d", redirects,
                            uopc_pd_redirect_max));
    end
  endfunction

  // Micro-ops per cycle over the delivery window with the cause of every short cycle, and the
  // delivery_min_pct bound
  function automatic void report_delivery();
    longint unsigned histogram[];
    longint unsigned causes[];
    int unsigned min_pct;
    bit bounded = $value$plusargs("delivery_min_pct=%d", min_pct);
    string line;
    longint unsigned width_total = longint'(knobs.delivery_cycles) * DecodeWidth;
    if (!u_backend.delivery_started ||
        u_backend.cycle < u_backend.delivery_start + knobs.delivery_cycles) begin
      $display("MEASURE delivery [%s]: program ended before %0d cycles of the loop",
               knobs.make_target, knobs.delivery_cycles);
      if (bounded) sq_tb_error("delivery_min_pct: the delivery window did not close");
      return;
    end
    $display("MEASURE delivery [%s]: %0d micro-ops in %0d cycles, %s of decode width %0d",
             knobs.make_target, u_backend.delivery_count, knobs.delivery_cycles, percent(
             u_backend.delivery_count, width_total), DecodeWidth);
    u_backend.delivery_profile(histogram, causes);
    line = "";
    foreach (histogram[i]) begin
      line = {line, $sformatf("%s%0d:%0d", (i == 0) ? "" : " ", i, histogram[i])};
    end
    $display("MEASURE delivery per cycle [%s]: micro-ops:cycles %s", knobs.make_target, line);
    line = "";
    foreach (causes[i]) begin
      if (causes[i] == 0) continue;
      line = {line, $sformatf("%s%s %0d", (line == "") ? "" : ", ",
                              u_backend.short_cause_name(i), causes[i])};
    end
    if (line == "") line = "none";
    $display("MEASURE delivery short cycles [%s]: %s", knobs.make_target, line);
    if (bounded && 100 * u_backend.delivery_count < longint'(min_pct) * width_total) begin
      sq_tb_limit_miss("delivery", $sformatf("delivery %s of decode width, below %0d %%", percent(
                       u_backend.delivery_count, width_total), min_pct));
    end
  endfunction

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

  // mpki_check=ratio|model: the conditional mispredicts stay within 1.05 times the reference
  // model's, and with ratio also within 0.7 times the gshare's, both scored at the design's update
  // timing. Without the knob the figures are only reported. The counts share one instruction
  // count, so they are compared directly.
  function automatic void bound_conditional_mpki();
    string mode;
    string program_name = sq_ref_pkg::sq_ref_program_name(knobs.trace_file);
    longint unsigned design_count = u_backend.mispredicts_cond;
    longint unsigned reference_count;
    longint unsigned gshare_count;
    if (!$value$plusargs("mpki_check=%s", mode)) return;
    if (mode != "ratio" && mode != "model") begin
      sq_tb_error($sformatf("mpki_check=%s: expected ratio or model", mode));
      return;
    end
    if (!sq_tb_ref_time_pkg::ready()) begin
      sq_tb_error("mpki_check: no FTQ allocation monitor, so the models have no timing");
      return;
    end
    reference_count = sq_tb_ref_time_pkg::reference.cond_mispredicts();
    gshare_count = sq_tb_ref_time_pkg::gshare.cond_mispredicts();
    if (sq_tb_ref_time_pkg::reference.cond_branches() == 0 ||
        sq_tb_ref_time_pkg::reference.insns() != u_backend.ref_model.insns()) begin
      sq_tb_error($sformatf("mpki_check: the timed model scored %0d instructions, %0d %s",
                            sq_tb_ref_time_pkg::reference.insns(), u_backend.ref_model.insns(),
                            "committed, and needs a conditional branch"));
      return;
    end
    if (100 * design_count > 105 * reference_count) begin
      sq_tb_limit_miss("model", $sformatf(
                       "conditional mispredicts %0d exceed 1.05 times the reference's %0d",
                       design_count, reference_count));
    end
    if (mode != "ratio") return;
    if (!sq_ref_pkg::sq_ref_carries_ratio(program_name)) begin
      sq_tb_error($sformatf("mpki_check=ratio on %s, which does not carry the gshare ratio",
                            program_name));
      return;
    end
    if (10 * design_count > 7 * gshare_count) begin
      sq_tb_limit_miss("gshare", $sformatf(
                       "conditional mispredicts %0d exceed 0.7 times the gshare's %0d",
                       design_count, gshare_count));
    end
  endfunction

  // Loop predictor and corrector counters of the design beside the decisions of the instant-update
  // reference model. LOOP_LOST counts the predictions that the design lost to entries out of sync,
  // which the model makes. A predictor that CTRL keeps off for the whole run decides nothing.
  function automatic void report_lpsc();
    sq_ref_pkg::sq_ref_model model = u_backend.ref_model;
    longint unsigned branches = model.cond_branches();
    longint unsigned sc_right = lpsc_counters[0];
    longint unsigned sc_wrong = lpsc_counters[1];
    longint unsigned loop_right = lpsc_counters[2];
    longint unsigned loop_wrong = lpsc_counters[3];
    int unsigned ctrl_ever = knobs.ctrl | knobs.ctrl_to;
    int unsigned min_pct;
    $display("MEASURE loop and corrector [%s]: %s %0d, %s %0d, %s %0d, %s %0d, %s %0d, %s %0d; %s",
             knobs.make_target, "SC_INVERT_RIGHT", sc_right, "SC_INVERT_WRONG", sc_wrong,
             "LOOP_RIGHT", loop_right, "LOOP_WRONG", loop_wrong, "LOOP_DESYNC", lpsc_counters[4],
             "LOOP_LOST", lpsc_counters[5], $sformatf(
             "%s inverted right %0d, wrong %0d, loop right %0d, wrong %0d, of %0d %s",
             "instant reference", model.lpsc.sc_invert_right, model.lpsc.sc_invert_wrong,
             model.lpsc.loop_right, model.lpsc.loop_wrong, branches, "conditional branches"));
    $display("MEASURE loop exits [%s]: the instant reference's loop predictor got %0d %s %0d",
             knobs.make_target, u_backend.loop_exits_model,
             "right, of which the design mispredicted", u_backend.loop_exits_lost);

    if (!ctrl_ever[sq_ref_lpsc_pkg::EnableSc] && sc_right + sc_wrong != 0)
      sq_tb_error($sformatf("the corrector inverted %0d directions while disabled",
                            sc_right + sc_wrong));
    if (!ctrl_ever[sq_ref_lpsc_pkg::EnableLoop] && loop_right + loop_wrong != 0)
      sq_tb_error($sformatf("the loop predictor made %0d predictions while disabled",
                            loop_right + loop_wrong));
    if (sc_right + sc_wrong > branches || loop_right + loop_wrong > branches)
      sq_tb_error($sformatf("loop or corrector counters exceed the %0d committed %s", branches,
                            "conditional branches"));
    if (loop_wrong > u_backend.mispredicts_cond)
      sq_tb_error($sformatf("LOOP_WRONG %0d exceeds the %0d conditional mispredicts", loop_wrong,
                            u_backend.mispredicts_cond));

    // loop_exit_min_pct: the design predicts at least that share of the exits that the model's loop
    // predictor got right. An entry that drops out of sync and stays out loses every exit.
    if ($value$plusargs("loop_exit_min_pct=%d", min_pct)) begin
      if (u_backend.loop_exits_model == 0) begin
        sq_tb_error("loop_exit_min_pct: the reference model predicted no loop exit");
      end else if (100 * (u_backend.loop_exits_model - u_backend.loop_exits_lost) <
                   longint'(min_pct) * u_backend.loop_exits_model) begin
        sq_tb_error($sformatf("the design mispredicted %0d of the %0d loop exits %s, over %0d %%",
                              u_backend.loop_exits_lost, u_backend.loop_exits_model,
                              "that the reference model predicted", 100 - min_pct));
      end
    end

    // loop_right_min_pct: the design makes at least that share of the model's right loop
    // predictions. A back edge split over two entries never becomes confident.
    if (!$value$plusargs("loop_right_min_pct=%d", min_pct)) return;
    if (model.lpsc.loop_right == 0) begin
      sq_tb_error("loop_right_min_pct: the reference model made no right loop prediction");
      return;
    end
    if (100 * loop_right < longint'(min_pct) * model.lpsc.loop_right) begin
      sq_tb_error($sformatf("LOOP_RIGHT %0d is below %0d %% of the reference model's %0d",
                            loop_right, min_pct, model.lpsc.loop_right));
    end
  endfunction

  // Ratio of the design's figure to a model's, for the MEASURE line
  function automatic string mpki_ratio(string name, real rtl_mpki, real model_mpki);
    if (model_mpki == 0.0) return $sformatf("no %s mispredicts", name);
    return $sformatf("RTL to %s %0.3f", name, rtl_mpki / model_mpki);
  endfunction

  task automatic report();
    real ref_mpki;
    real gshare_mpki;
    real timed_ref_mpki;
    real timed_gshare_mpki;
    string timed;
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
    if (sq_tb_uopc_pkg::uopc_watched) begin
      report_penalty("micro-op cache hit", u_backend.penalties_uopc, $sformatf(
                     "limit %0d", u_backend.uopc_penalty_limit()));
    end
    report_penalty("instruction-cache hit", u_backend.penalties_icache, $sformatf(
                   "limit %0d", u_backend.icache_penalty_limit()));
    report_penalty("other (ITLB or cache miss, FTQ full, fault)", u_backend.penalties_other,
                   "no limit");
    report_penalty("straddling target at a branch or jump, limited classes",
                   u_backend.penalties_edge_cfi, "counted in its class above");
    report_penalty("straddling target at another instruction, limited classes",
                   u_backend.penalties_edge_other, "counted in its class above");
    bound_penalties();
    bound_uopc_share();
    bound_predecode_redirects();
    bound_uopc_hit_wait();
    if (knobs.ctrl[7]) prefetch = "on";
    else prefetch = "off";
    $display("MEASURE demand misses [%s]: %0d in %0d instructions, %s per thousand, %s %s",
             knobs.make_target, icache_misses, run_insns, per_thousand(icache_misses, run_insns),
             "next-line prefetch", prefetch);
    if (knobs.delivery_after != 0) report_delivery();
    if (insns != 0) begin
      rtl_mpki = 1000.0 * real'(u_backend.mispredicts_cond) / real'(insns);
      ref_mpki = u_backend.ref_model.cond_mpki();
      gshare_mpki = u_backend.gshare_model.cond_mpki();
      program_name = sq_ref_pkg::sq_ref_program_name(knobs.trace_file);

      // The limits take the timed figures; the instant ones are for comparison
      if (sq_tb_ref_time_pkg::ready()) begin
        timed_ref_mpki = sq_tb_ref_time_pkg::reference.cond_mpki();
        timed_gshare_mpki = sq_tb_ref_time_pkg::gshare.cond_mpki();
        timed = $sformatf("reference %0.3f, gshare %0.3f at the design's timing (latency %0d)",
                          timed_ref_mpki, timed_gshare_mpki,
                          sq_tb_ref_time_pkg::reference.update_latency());
        ratio = mpki_ratio("reference", rtl_mpki, timed_ref_mpki);
        if (!sq_ref_pkg::sq_ref_carries_ratio(program_name))
          ratio = {ratio, ", does not carry the gshare ratio"};
        else ratio = {ratio, ", ", mpki_ratio("gshare", rtl_mpki, timed_gshare_mpki)};
      end else begin
        timed = "no timed figures without the FTQ allocation monitor";
        ratio = "no ratio";
      end
      $display("MEASURE conditional MPKI [%s]: RTL %0.3f, %s; %s %0.3f, gshare %0.3f (%0d %s); %s",
               knobs.make_target, rtl_mpki, timed, "instant update: reference", ref_mpki,
               gshare_mpki, u_backend.ref_model.cond_branches(), "conditional branches", ratio);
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
      report_lpsc();
    end
    bound_return_mispredicts();
    bound_conditional_mpki();
    sq_tb_ref_time_pkg::report_by_pc(knobs.make_target, u_backend.mispredicts_cond);
    sq_tb_ref_time_pkg::close_timing();
    sq_tb_pred_pkg::final_report(knobs.make_target, knobs.ctrl, u_backend.redirects_sent);
  endtask

  initial begin
    // A real falling edge, so that every asynchronous reset fires before the first clock edge
    rst_n = 1'b1;
    sq_tb_setup();
    #1;
    reset_at   = knobs.reset_at;
    max_cycles = knobs.max_cycles;
    ctrl_at    = knobs.ctrl_at;
    $display("SQ-TB: test %s build %s seed %0d: %0d trace instructions from %h to %h",
             knobs.test_name, knobs.build_name, knobs.seed, trace.insns.size(), trace.entry_pc,
             trace.end_pc);

    reset_and_boot(4);
    u_regs.check_map(Cfg.FetchBytes, DecodeWidth);
    if (knobs.ctrl_at != 0) begin
      fork
        change_ctrl_in_traffic();
      join_none
    end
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
    u_reset_check.finish($test$plusargs("unknown_start"));
    if (error_count != 0) begin
      $error("SQ-TB: FAIL test %s with %0d errors", knobs.test_name, error_count);
      $fatal(1, "SQ-TB: test failed");
    end
    if (known_miss_count != 0) begin
      string missed = "";
      foreach (known_missed[i]) missed = {missed, (i == 0) ? "" : ",", known_missed[i]};
      $display("SQ-TB: KNOWN limits missed: %s", missed);
    end
    $display("SQ-TB: PASS test %s build %s seed %0d", knobs.test_name, knobs.build_name,
             knobs.seed);
    $finish;
  end

endmodule
