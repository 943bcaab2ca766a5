// Random unit test of the fetch target queue against a reference queue model
module tb;
  import sq_pkg::*;

  parameter bit Small = 1'b0;
  parameter int Cycles = 24000;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int Entries = Cfg.FtqEntries;
  localparam int Halfwords = Cfg.FetchBytes / 2;
  localparam int HwIdxBits = $clog2(Halfwords);
  localparam int LoopBlocks = 5;
  localparam int Unset = 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Power-up reset edge
  initial #1 rst_n = 1'b0;

  // DUT ports
  logic alloc_valid;
  sq_vaddr_t alloc_pc;
  sq_vaddr_t alloc_next_pc;
  sq_pred_t alloc_pred;
  logic alloc_ready;
  sq_ftq_idx_t alloc_idx;
  logic s2_valid;
  sq_ftq_idx_t s2_idx;
  sq_pred_t s2_pred;
  sq_pred_meta_t s2_meta;
  sq_redirect_t redirect;
  logic pd_summary_valid;
  sq_ftq_idx_t pd_summary_idx;
  sq_pd_summary_t pd_summary;
  logic fetch_valid;
  sq_fetch_block_t fetch_block;
  logic fetch_ready;
  logic [CommitWidth-1:0] commit_valid;
  sq_ftq_idx_t commit_idx;
  sq_pred_update_t update;
  sq_ftq_idx_t [CommitWidth-1:0] pc_rd_idx;
  sq_vaddr_t [CommitWidth-1:0] pc_rd_start;
  sq_vaddr_t [CommitWidth-1:0] pc_rd_next;
  sq_ftq_idx_t head;
  logic restore_valid;
  logic restore_from_s2;
  sq_hist_cp_t restore_hist;
  sq_ras_cp_t restore_ras;
  sq_hist_bits_t restore_bits;
  sq_ras_act_t restore_act;

  sq_ftq #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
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
      .commit_valid_i    (commit_valid),
      .commit_idx_i      (commit_idx),
      .update_o          (update),
      .pc_rd_idx_i       (pc_rd_idx),
      .pc_rd_start_o     (pc_rd_start),
      .pc_rd_next_o      (pc_rd_next),
      .head_o            (head)
  );

  // Reference model of one queue entry
  typedef struct {
    int unsigned serial;
    sq_ftq_idx_t idx;
    sq_vaddr_t start_pc;
    sq_pred_t pred;
    sq_pred_meta_t meta;
    sq_pd_summary_t pd;
    bit pd_valid;
    bit mispredict;
    bit s2_done;
    bit fetched;
    int f2_due;
    bit f2_done;
    int max_offset;
  } entry_t;

  entry_t live[$];  // head to BPU pointer, oldest first
  entry_t pending[$];  // committed, update not seen yet

  int cycle;
  int errors;
  int unsigned next_serial;
  sq_ftq_idx_t model_bpu;
  sq_vaddr_t s0_pc;
  bit s1_valid;
  int unsigned s1_serial;
  bit s2_stage_valid;
  int unsigned s2_serial;

  // Test modes
  bit stop_alloc;
  bit no_redirects;
  bit commit_stall;
  bit loop_mode;
  int p_alloc;
  int p_fetch;
  int p_commit;
  int p_pair;
  sq_vaddr_t loop_pc[LoopBlocks];

  // PC read probes sampled at the last edge, one per lane
  bit [CommitWidth-1:0] probe_valid;
  int unsigned probe_serial[CommitWidth];
  int unsigned committed_serial[$];

  // Handshakes open one cycle after reset
  bit model_live;

  // Checkpoint restore due in this cycle, from a back-end or pre-decode redirect at the last edge
  typedef struct {
    bit valid;
    bit from_s2;
    bit check_meta;
    sq_pred_meta_t meta;
    sq_hist_bits_t bits;
    sq_ras_act_t act;
  } restore_t;

  restore_t expect_restore;

  // Scenario counters
  int n_bypass;
  int n_full;
  int n_kind[4];
  int n_predecode;
  int n_override;
  int n_rewind;
  int n_empty;
  int n_updates;
  int n_no_summary;
  int n_r4;
  int n_resets;
  int n_alloc_ignored;
  int n_pd_s2_same;
  int n_pd_repair;
  int n_update_s0_target;
  int n_fetch_s0_next;
  int n_squashed;
  int n_commits;
  int n_pair_commits;
  int n_pair_redirects;
  int n_probe_lane[CommitWidth];
  int n_probe_same;
  int n_probe_committed;
  int n_probe_pending;
  int n_probe_freed;
  int n_restores;
  int n_restore_meta;
  int n_restore_bits;
  int n_restore_push;
  int n_restore_s2;
  int n_restore_parked;
  int n_s2_parked;

  function automatic int start_hw(sq_vaddr_t pc);
    return int'(pc[HwIdxBits:1]);
  endfunction

  function automatic sq_vaddr_t packet_base(sq_vaddr_t pc);
    return pc & ~(sq_vaddr_t'(Cfg.FetchBytes) - 1'b1);
  endfunction

  function automatic sq_vaddr_t random_pc();
    sq_vaddr_t pc;
    pc = sq_vaddr_t'({$urandom(), $urandom()});
    pc[0] = 1'b0;
    return pc;
  endfunction

  function automatic int first_offset(entry_t e);
    return (start_hw(e.start_pc) == 0) ? -1 : start_hw(e.start_pc);
  endfunction

  function automatic sq_pred_t random_pred(sq_vaddr_t pc);
    sq_pred_t pred;
    int first;
    first = start_hw(pc);
    pred.taken = 1'($urandom_range(1));
    pred.end_offset = sq_hw_t'(first + $urandom_range(Halfwords - 1 - first));
    for (int i = 0; i < 2; i++) begin
      pred.slots[i].valid  = 1'($urandom_range(1));
      pred.slots[i].offset = sq_hw_t'($urandom_range(Halfwords - 1));
      pred.slots[i].kind   = sq_cfi_e'($urandom_range(7));
    end
    pred.behind_taken  = 1'($urandom_range(1));
    pred.behind_offset = sq_hw_t'($urandom_range(Halfwords - 1));
    return pred;
  endfunction

  function automatic sq_pd_summary_t random_summary(sq_vaddr_t pc);
    sq_pd_summary_t summary;
    int first;
    first = start_hw(pc);
    summary.third = 1'($urandom_range(1));
    for (int i = 0; i < 2; i++) begin
      summary.cfi[i].valid = $urandom_range(3) != 0;
      summary.cfi[i].offset = sq_hw_t'($urandom_range(Halfwords - 1, first));
      summary.cfi[i].kind = sq_cfi_e'($urandom_range(7, 1));
      summary.cfi[i].target_lo = TargetLoBits'($urandom());
      summary.cfi[i].carry = sq_carry_e'($urandom_range(2));
    end
    if (summary.cfi[1].offset < summary.cfi[0].offset) begin
      sq_hw_t swap;
      swap = summary.cfi[0].offset;
      summary.cfi[0].offset = summary.cfi[1].offset;
      summary.cfi[1].offset = swap;
    end
    return summary;
  endfunction

  function automatic sq_pred_meta_t random_meta();
    logic [$bits(sq_pred_meta_t)+31:0] bits;
    for (int i = 0; i < $bits(sq_pred_meta_t) / 32 + 1; i++) bits[32*i+:32] = $urandom();
    return sq_pred_meta_t'(bits);
  endfunction

  // Corrected history bits and return-stack action of a redirected block, from the summary that
  // the FTQ held when the redirect came and the block's corrected end
  function automatic restore_t corrected(input entry_t summary_from, input sq_pred_t pred,
                                         input bit empty);
    restore_t result;
    result = '{default: 0};
    result.valid = 1'b1;
    if (!summary_from.pd_valid || empty) return result;
    for (int i = 0; i < 2; i++) begin
      sq_pd_cfi_t cfi;
      cfi = summary_from.pd.cfi[i];
      if (!cfi.valid || cfi.offset > pred.end_offset) continue;
      if (cfi.kind == SqCfiBranch) begin
        result.bits.bits[result.bits.count] = pred.taken && cfi.offset == pred.end_offset;
        result.bits.count++;
      end
      if (pred.taken && cfi.offset == pred.end_offset) begin
        result.act.op = sq_ras_op(cfi.kind);
      end
    end
    if (result.act.op != SqRasNone) begin
      sq_vaddr_t push_pc;
      push_pc = packet_base(summary_from.start_pc) + sq_vaddr_t'(2 * (int'(pred.end_offset) + 1));
      result.act.push = push_pc[VaddrBits-1:1];
    end
    return result;
  endfunction

  function automatic sq_vaddr_t fall_through(sq_vaddr_t pc, sq_pred_t pred);
    return packet_base(pc) + sq_vaddr_t'(2 * (int'(pred.end_offset) + 1));
  endfunction

  function automatic int live_pos(int unsigned serial);
    foreach (live[p]) if (live[p].serial == serial) return p;
    return -1;
  endfunction

  function automatic int fetched_count();
    int count;
    count = 0;
    while (count < live.size() && live[count].fetched) count++;
    return count;
  endfunction

  function automatic bit delivered(entry_t e);
    return e.fetched && e.f2_done && e.s2_done;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // Block end after a back-end redirect, as the commit update must report it
  task automatic apply_backend(inout entry_t e, input sq_redir_kind_e kind, input int offset,
                               input bit taken, input sq_vaddr_t target);
    int first;
    first = start_hw(e.start_pc);
    if (kind == SqRedirMispredict || kind == SqRedirRestart) begin
      if (kind == SqRedirMispredict) e.mispredict = 1'b1;
      if (kind == SqRedirMispredict && taken) begin
        int found;
        found = -1;
        for (int i = 0; i < 2; i++) begin
          if (found < 0 && e.pd.cfi[i].valid && int'(e.pd.cfi[i].offset) >= offset) begin
            found = int'(e.pd.cfi[i].offset);
          end
        end
        if (found < 0) found = (offset < 0) ? 0 : offset;
        e.pred.taken = 1'b1;
        e.pred.end_offset = sq_hw_t'(found);
      end else begin
        int target_hw;
        target_hw = start_hw(target);
        e.pred.taken = 1'b0;
        if (packet_base(target) == packet_base(e.start_pc) && target_hw > offset && target_hw >= 1)
          e.pred.end_offset = sq_hw_t'(target_hw - 1);
        else e.pred.end_offset = sq_hw_t'(Halfwords - 1);
      end
      e.max_offset = offset;
    end else begin
      e.pred.taken = 1'b0;
      if (offset <= first) begin
        e.pd_valid = 1'b0;
        n_empty++;
      end else begin
        e.pred.end_offset = sq_hw_t'(offset - 1);
      end
      e.max_offset = offset - 1;
    end
  endtask

  // Stimulus chosen for the current cycle
  typedef struct {
    bit redirect_valid;
    sq_redir_src_e src;
    sq_redir_kind_e kind;
    int unsigned redirect_serial;
    int offset;
    bit taken;
    sq_vaddr_t target;
    bit s2_write;
    bit f2_fire;
    int unsigned f2_serial;
    bit summary_sent;
    int commits;
    int unsigned probe_serial[CommitWidth];
    bit [CommitWidth-1:0] probe_valid;
  } stimulus_t;

  stimulus_t stim;

  task automatic idle_inputs();
    alloc_valid = 1'b0;
    alloc_pc = s0_pc;
    alloc_next_pc = '0;
    alloc_pred = '0;
    s2_valid = 1'b0;
    s2_idx = '0;
    s2_pred = '0;
    s2_meta = '0;
    redirect = '0;
    pd_summary_valid = 1'b0;
    pd_summary_idx = '0;
    pd_summary = '0;
    fetch_ready = 1'b0;
    commit_valid = '0;
    commit_idx = '0;
    pc_rd_idx = '0;
  endtask

  // Pick this cycle's redirect, S2 write, F2 summary, allocation and commit
  task automatic drive();
    int candidates[$];
    int pos;
    stim = '{
        src: SqSrcNone,
        kind: SqRedirMispredict,
        target: '0,
        probe_serial: '{default: 0},
        default: 0
    };
    idle_inputs();

    // Back-end redirect on a delivered block with micro-ops left
    if (!no_redirects && $urandom_range(99) < 4) begin
      foreach (live[p]) begin
        if (delivered(live[p])) begin
          if (live[p].max_offset == Unset) live[p].max_offset = int'(live[p].pred.end_offset);
          if (live[p].max_offset >= first_offset(live[p])) candidates.push_back(p);
        end
      end
      if (candidates.size() > 0) begin
        entry_t e;
        int low;
        sq_vaddr_t offset_pc;
        int length;
        pos = candidates[$urandom_range(candidates.size()-1)];
        e = live[pos];
        low = first_offset(e);
        stim.redirect_valid = 1'b1;
        stim.src = SqSrcBackend;
        stim.redirect_serial = e.serial;
        stim.kind = sq_redir_kind_e'($urandom_range(3));
        stim.offset = low + int'($urandom_range(e.max_offset - low));
        if (stim.kind == SqRedirMispredict && e.pd_valid && 1'($urandom_range(1))) begin
          // Aim at a pre-decoded branch or just before one
          int aim;
          aim = int'(e.pd.cfi[$urandom_range(1)].offset) - int'($urandom_range(1));
          if (aim >= low && aim <= e.max_offset) stim.offset = aim;
        end
        offset_pc = packet_base(e.start_pc) + sq_vaddr_t'(2 * stim.offset);
        length = (stim.offset < 0) ? 4 : 2 * int'($urandom_range(2, 1));
        unique case (stim.kind)
          SqRedirMispredict: begin
            stim.taken  = 1'($urandom_range(1));
            stim.target = stim.taken ? random_pc() : offset_pc + sq_vaddr_t'(length);
          end
          SqRedirRestart: stim.target = offset_pc + sq_vaddr_t'(length);
          SqRedirReplay: stim.target = offset_pc;
          default: stim.target = random_pc();
        endcase
      end
    end

    // F2 takes the oldest fetched block whose bytes have arrived
    pos = fetched_count();
    for (int p = 0; p < pos; p++) begin
      if (!live[p].f2_done) begin
        if (live[p].f2_due <= cycle && $urandom_range(9) != 0) begin
          stim.f2_fire = 1'b1;
          stim.f2_serial = live[p].serial;
          stim.summary_sent = $urandom_range(19) != 0;
          if (stim.summary_sent) begin
            pd_summary_valid = 1'b1;
            pd_summary_idx = live[p].idx;
            pd_summary = random_summary(live[p].start_pc);
          end
          if (!stim.redirect_valid && !no_redirects && $urandom_range(99) < 7) begin
            stim.redirect_valid = 1'b1;
            stim.src = SqSrcPredecode;
            stim.redirect_serial = live[p].serial;
            stim.offset = start_hw(live[p].start_pc) +
                int'($urandom_range(Halfwords - 1 - start_hw(live[p].start_pc)));
            stim.taken = 1'($urandom_range(1));
            stim.target = stim.taken ? random_pc() :
                packet_base(live[p].start_pc) + sq_vaddr_t'(2 * (stim.offset + 1));
            // A history or return-stack repair keeps the predicted end, outcome and target
            if ($urandom_range(2) == 0) begin
              stim.offset = int'(live[p].pred.end_offset);
              stim.taken = live[p].pred.taken;
              stim.target = (p + 1 < live.size()) ? live[p+1].start_pc : s0_pc;
            end
          end
        end
        break;
      end
    end

    // S2 final prediction, with an override now and then
    if (s2_stage_valid) begin
      pos = live_pos(s2_serial);
      if (pos < 0) fail("S2 block missing from the model");
      else begin
        bit squashed;
        squashed = stim.redirect_valid && stim.redirect_serial != s2_serial;
        if (!squashed || 1'($urandom_range(1))) begin
          stim.s2_write = 1'b1;
          s2_valid = 1'b1;
          s2_idx = live[pos].idx;
          s2_pred = ($urandom_range(3) == 0) ? random_pred(live[pos].start_pc) : live[pos].pred;
          s2_meta = random_meta();
          if (!stim.redirect_valid && !no_redirects && $urandom_range(99) < 7) begin
            stim.redirect_valid = 1'b1;
            stim.src = SqSrcOverride;
            stim.redirect_serial = s2_serial;
            s2_pred = random_pred(live[pos].start_pc);
            stim.offset = int'(s2_pred.end_offset);
            stim.taken = s2_pred.taken;
            stim.target = s2_pred.taken ? random_pc() : fall_through(live[pos].start_pc, s2_pred);
          end
        end
        if (stim.redirect_valid && stim.src == SqSrcPredecode && stim.redirect_serial == s2_serial)
          n_pd_s2_same++;
      end
    end

    if (stim.redirect_valid) begin
      pos = live_pos(stim.redirect_serial);
      redirect.valid = 1'b1;
      redirect.src = stim.src;
      redirect.kind = stim.kind;
      redirect.ftq_idx = live[pos].idx;
      redirect.offset = sq_offset_t'(stim.offset);
      redirect.taken = stim.taken;
      redirect.target = stim.target;
    end

    // S0 allocation; the BPU gates it under a redirect, but not always here
    if (!stop_alloc && $urandom_range(
            99
        ) < p_alloc && (!stim.redirect_valid || $urandom_range(
            9
        ) == 0)) begin
      alloc_valid = 1'b1;
      alloc_pc = s0_pc;
      alloc_pred = random_pred(s0_pc);
      if (loop_mode) begin
        int loop_index;
        loop_index = 0;
        for (int i = 0; i < LoopBlocks; i++) if (loop_pc[i] == s0_pc) loop_index = i;
        alloc_pred.taken = 1'b1;
        alloc_next_pc = loop_pc[(loop_index+1)%LoopBlocks];
      end else begin
        alloc_next_pc = alloc_pred.taken ? random_pc() : fall_through(s0_pc, alloc_pred);
      end
    end

    fetch_ready = $urandom_range(99) < p_fetch;

    // In-order commit of up to two delivered blocks. A redirect in the same cycle must name a
    // block younger than every one committed.
    while (stim.commits < CommitWidth && stim.commits < live.size() && !commit_stall &&
           delivered(live[stim.commits]) &&
           !(stim.redirect_valid && stim.redirect_serial == live[stim.commits].serial) &&
           $urandom_range(99) < (stim.commits == 0 ? p_commit : p_pair)) begin
      commit_valid[stim.commits] = 1'b1;
      stim.commits++;
    end
    if (stim.commits > 0) commit_idx = live[0].idx;

    // PC reads on both lanes: a random live block, a block committed in this cycle, a committed
    // block whose entry may be freed in this cycle, or the other lane's block
    for (int lane = 0; lane < CommitWidth; lane++) begin
      int choice;
      choice = $urandom_range(9);
      if (lane > 0 && choice == 0 && stim.probe_valid[0]) begin
        pc_rd_idx[lane] = pc_rd_idx[0];
        stim.probe_valid[lane] = 1'b1;
        stim.probe_serial[lane] = stim.probe_serial[0];
      end else if (choice <= 2 && stim.commits > 0) begin
        pos = $urandom_range(stim.commits - 1);
        pc_rd_idx[lane] = live[pos].idx;
        stim.probe_valid[lane] = 1'b1;
        stim.probe_serial[lane] = live[pos].serial;
      end else if (choice <= 4 && pending.size() > 0) begin
        pos = $urandom_range(pending.size() - 1);
        pc_rd_idx[lane] = pending[pos].idx;
        stim.probe_valid[lane] = 1'b1;
        stim.probe_serial[lane] = pending[pos].serial;
      end else if (live.size() > 0) begin
        pos = $urandom_range(live.size() - 1);
        if (loop_mode && live.size() == Entries) pos = live.size() - 1;
        pc_rd_idx[lane] = live[pos].idx;
        stim.probe_valid[lane] = 1'b1;
        stim.probe_serial[lane] = live[pos].serial;
      end else begin
        pc_rd_idx[lane] = sq_ftq_idx_t'($urandom_range(Entries - 1));
      end
    end
  endtask

  // S2 writes parked inside the FTQ
  always @(posedge clk) begin
    if (rst_n && u_dut.s2_park) n_s2_parked++;
  end

  // Compare the outputs of this cycle with the model
  task automatic check(output bit alloc_fire, output bit fetch_fire, output bit bypass);
    int fetched;
    sq_fetch_block_t expected;
    bit expect_fetch;

    if (alloc_idx !== model_bpu)
      fail($sformatf("alloc_idx %0d, expected %0d", alloc_idx, model_bpu));
    if (head !== (live.size() > 0 ? live[0].idx : model_bpu))
      fail($sformatf("head %0d wrong", head));
    if (live.size() == Entries && alloc_ready !== 1'b0) fail("ready while every entry is live");
    if (!model_live && (alloc_ready !== 1'b0 || fetch_valid !== 1'b0))
      fail("a handshake is open in the first cycle after reset");
    if (model_live && live.size() + pending.size() < Entries && alloc_ready !== 1'b1)
      fail($sformatf("not ready with %0d live and %0d pending", live.size(), pending.size()));
    if (alloc_valid && !alloc_ready) n_full++;

    alloc_fire = alloc_valid && alloc_ready && !redirect.valid;
    if (alloc_valid && alloc_ready && redirect.valid) n_alloc_ignored++;

    // Fetch order and content
    fetched = fetched_count();
    bypass = fetched == live.size();
    expect_fetch = model_live && (!bypass || (alloc_valid && alloc_ready));
    if (fetch_valid !== expect_fetch)
      fail($sformatf("fetch_valid %b, expected %b", fetch_valid, expect_fetch));
    if (expect_fetch) begin
      if (bypass) begin
        expected = '{model_bpu, alloc_pc, alloc_next_pc, alloc_pred};
      end else begin
        expected.ftq_idx = live[fetched].idx;
        expected.start_pc = live[fetched].start_pc;
        expected.next_pc = (fetched + 1 < live.size()) ? live[fetched+1].start_pc : s0_pc;
        expected.pred = live[fetched].pred;
      end
      if (fetch_block !== expected) begin
        fail($sformatf("fetch block %p, expected %p", fetch_block, expected));
      end
    end
    fetch_fire = fetch_valid && fetch_ready;
    if (fetch_fire && bypass) n_bypass++;
    if (fetch_fire && !bypass && fetched + 1 == live.size()) n_fetch_s0_next++;

    // PC read lanes for the indices sampled at the last edge. Committed blocks stay in their
    // entries until their update is read, and an entry freed at that edge is rewritten one edge
    // later at the earliest, so a block with a summary that is still pending is checked too. One
    // without a summary may have been freed long before, and its read is unspecified.
    for (int lane = 0; lane < CommitWidth; lane++) begin
      if (probe_valid[lane]) begin
        entry_t order[$];
        int p;
        order = {pending, live};
        p = -1;
        foreach (order[q]) if (order[q].serial == probe_serial[lane]) p = q;
        if (p >= 0 && p < pending.size() && !order[p].pd_valid) p = -1;
        if (p >= 0) begin
          sq_vaddr_t expected_next;
          expected_next = (p + 1 < order.size()) ? order[p+1].start_pc : s0_pc;
          n_probe_lane[lane]++;
          if (pc_rd_start[lane] !== order[p].start_pc) begin
            fail($sformatf("PC read lane %0d start %h, expected %h", lane, pc_rd_start[lane],
                           order[p].start_pc));
          end
          if (pc_rd_next[lane] !== expected_next) begin
            fail($sformatf("PC read lane %0d next %h, expected %h", lane, pc_rd_next[lane],
                           expected_next));
          end
          if (p < pending.size()) n_probe_pending++;
          foreach (committed_serial[c]) if (committed_serial[c] == probe_serial[lane]) n_probe_committed++;
          if (update.valid === 1'b1 && p < pending.size()) begin
            // The update of this cycle is that of the first pending block with a summary
            int first;
            first = 0;
            while (first < pending.size() && !pending[first].pd_valid) first++;
            if (first == p) n_probe_freed++;
          end
          if (live.size() == Entries && p == pending.size() + Entries - 1) begin
            // Youngest entry of a full queue: its following row holds the oldest block
            if (s0_pc == live[0].start_pc) fail("R4 probe cannot tell S0 PC from the oldest block");
            n_r4++;
          end
        end
      end
    end
    if (probe_valid[0] && probe_valid[1] && probe_serial[0] == probe_serial[1]) n_probe_same++;

    // Checkpoint restore of the redirect at the last edge
    if (restore_valid !== expect_restore.valid) begin
      fail($sformatf("restore valid %b, expected %b", restore_valid, expect_restore.valid));
    end else if (expect_restore.valid) begin
      n_restores++;
      if (restore_from_s2 !== expect_restore.from_s2) fail("restore does not name S2 as it should");
      if (expect_restore.from_s2) n_restore_s2++;
      if (expect_restore.check_meta) begin
        n_restore_meta++;
        if (u_dut.restore_from_parked_q) n_restore_parked++;
        if (restore_hist !== expect_restore.meta.hist || restore_ras !== expect_restore.meta.ras)
          fail($sformatf("restored checkpoint %p %p, expected %p %p", restore_hist, restore_ras,
                         expect_restore.meta.hist, expect_restore.meta.ras));
      end
      if (restore_bits !== expect_restore.bits) begin
        fail($sformatf("restore bits %p, expected %p", restore_bits, expect_restore.bits));
      end
      if (restore_act.op !== expect_restore.act.op ||
          (expect_restore.act.op != SqRasNone && restore_act.push !== expect_restore.act.push)) begin
        fail($sformatf("restore action %p, expected %p", restore_act, expect_restore.act));
      end
      if (expect_restore.bits.count != 0) n_restore_bits++;
      if (expect_restore.act.op != SqRasNone) n_restore_push++;
    end

    // Commit updates in order
    if (update.valid === 1'b1) begin
      entry_t e;
      sq_vaddr_t expected_target;
      while (pending.size() > 0 && !pending[0].pd_valid) begin
        void'(pending.pop_front());
        n_no_summary++;
      end
      if (pending.size() == 0) begin
        fail("update without a committed block");
      end else begin
        e = pending.pop_front();
        if (pending.size() > 0) expected_target = pending[0].start_pc;
        else if (live.size() > 0) expected_target = live[0].start_pc;
        else begin
          expected_target = s0_pc;
          n_update_s0_target++;
        end
        if (update.pc !== e.start_pc) fail("update pc wrong");
        if (update.pd !== e.pd) fail("update summary wrong");
        if (update.taken !== e.pred.taken) fail("update taken wrong");
        if (update.end_offset !== e.pred.end_offset) begin
          fail($sformatf("update end %0d, expected %0d", update.end_offset, e.pred.end_offset));
        end
        if (update.target !== expected_target) fail("update target wrong");
        for (int i = 0; i < 2; i++) begin
          if (update.br_taken[i] !== (e.pred.taken && e.pd.cfi[i].valid &&
                                      e.pd.cfi[i].offset == e.pred.end_offset))
            fail("update br_taken wrong");
        end
        if (update.mispredict !== e.mispredict) fail("update mispredict wrong");
        if (update.pred_slots !== e.pred.slots) fail("update slots wrong");
        if (update.meta !== e.meta)
          fail($sformatf("update meta %h, expected %h", update.meta, e.meta));
        n_updates++;
      end
    end else if (update.valid !== 1'b0) begin
      fail("update valid unknown");
    end
  endtask

  // Advance the model over the clock edge
  task automatic step_model(input bit alloc_fire, input bit fetch_fire, input bit bypass);
    int pos;
    int unsigned new_serial;
    entry_t redirected;
    bit redirect_s2;

    expect_restore = '{default: 0};
    if (stim.redirect_valid) begin
      redirected = live[live_pos(stim.redirect_serial)];
      redirect_s2 = stim.s2_write && s2_serial == stim.redirect_serial;
    end

    if (stim.s2_write) begin
      pos = live_pos(s2_serial);
      live[pos].pred = s2_pred;
      live[pos].meta = s2_meta;
      live[pos].s2_done = 1'b1;
    end

    if (stim.f2_fire) begin
      pos = live_pos(stim.f2_serial);
      if (stim.summary_sent) begin
        live[pos].pd = pd_summary;
        live[pos].pd_valid = 1'b1;
      end
      live[pos].f2_done = 1'b1;
    end

    if (fetch_fire && !bypass) begin
      pos = fetched_count();
      live[pos].fetched = 1'b1;
      live[pos].f2_due = cycle + int'($urandom_range(4, 2));
    end

    new_serial = 0;
    if (alloc_fire) begin
      entry_t e;
      // The row must be free: a committed block there must have sent its update already
      while (pending.size() > 0 && pending.find_first_index(
      x
      ) with (x.idx == model_bpu).size() > 0) begin
        entry_t old;
        old = pending.pop_front();
        if (old.pd_valid) fail($sformatf("entry %0d reused before its update", old.idx));
        else n_no_summary++;
        if (old.idx == model_bpu) break;
      end
      e.meta = '0;
      e.pd = '0;
      e.pd_valid = 1'b0;
      e.mispredict = 1'b0;
      e.s2_done = 1'b0;
      e.f2_done = 1'b0;
      e.serial = next_serial++;
      e.idx = model_bpu;
      e.start_pc = alloc_pc;
      e.pred = alloc_pred;
      e.fetched = fetch_fire && bypass;
      e.f2_due = cycle + int'($urandom_range(4, 2));
      e.max_offset = Unset;
      live.push_back(e);
      model_bpu = sq_ftq_next(model_bpu, Entries);
      s0_pc = alloc_next_pc;
      new_serial = e.serial;
    end

    if (stim.redirect_valid) begin
      pos = live_pos(stim.redirect_serial);
      unique case (stim.src)
        SqSrcBackend: begin
          n_kind[stim.kind]++;
          apply_backend(live[pos], stim.kind, stim.offset, stim.taken, stim.target);
          expect_restore = corrected(redirected, live[pos].pred,
                                     (stim.kind == SqRedirReplay || stim.kind == SqRedirTrap) &&
                                     stim.offset <= start_hw(redirected.start_pc));
        end
        SqSrcPredecode: begin
          sq_vaddr_t old_next;
          n_predecode++;
          // Only a change of end, outcome or target marks the block mispredicted
          old_next = (pos + 1 < live.size()) ? live[pos+1].start_pc : s0_pc;
          if (stim.taken != live[pos].pred.taken ||
              sq_hw_t'(stim.offset) != live[pos].pred.end_offset ||
              (stim.taken && stim.target != old_next)) begin
            live[pos].mispredict = 1'b1;
          end else begin
            n_pd_repair++;
          end
          live[pos].pred.taken = stim.taken;
          live[pos].pred.end_offset = sq_hw_t'(stim.offset);
          expect_restore = corrected(redirected, live[pos].pred, 1'b0);
        end
        default: begin
          n_override++;
          live[pos].pred.taken = stim.taken;
          live[pos].pred.end_offset = sq_hw_t'(stim.offset);
          if (live[pos].fetched) n_rewind++;
          live[pos].fetched = 1'b0;
          live[pos].f2_done = 1'b0;
        end
      endcase
      if (expect_restore.valid) begin
        expect_restore.from_s2 = redirect_s2;
        expect_restore.check_meta = !redirect_s2 && redirected.s2_done;
        expect_restore.meta = live[pos].meta;
      end
      n_squashed += live.size() - pos - 1;
      while (live.size() > pos + 1) void'(live.pop_back());
      model_bpu = sq_ftq_next(live[pos].idx, Entries);
      s0_pc = stim.target;
    end

    committed_serial.delete();
    for (int c = 0; c < stim.commits; c++) begin
      committed_serial.push_back(live[0].serial);
      pending.push_back(live.pop_front());
      n_commits++;
    end
    if (stim.commits == CommitWidth) begin
      n_pair_commits++;
      if (stim.redirect_valid) n_pair_redirects++;
    end

    // BPU stages
    if (stim.redirect_valid) begin
      s1_valid = 1'b0;
      s2_stage_valid = 1'b0;
    end else begin
      s2_stage_valid = s1_valid;
      s2_serial = s1_serial;
      s1_valid = alloc_fire;
      s1_serial = new_serial;
    end

    probe_valid  = stim.probe_valid;
    probe_serial = stim.probe_serial;
    model_live = 1'b1;
  endtask

  task automatic model_reset(input sq_vaddr_t boot_pc);
    live.delete();
    pending.delete();
    model_bpu = '0;
    s0_pc = boot_pc;
    s1_valid = 1'b0;
    s2_stage_valid = 1'b0;
    probe_valid = '0;
    committed_serial.delete();
    model_live = 1'b0;
    expect_restore = '{default: 0};
  endtask

  // One cycle: drive after the falling edge, check, then step over the rising edge
  task automatic run_cycle();
    bit alloc_fire;
    bit fetch_fire;
    bit bypass;
    @(negedge clk);
    drive();
    #1;
    check(alloc_fire, fetch_fire, bypass);
    @(posedge clk);
    step_model(alloc_fire, fetch_fire, bypass);
    cycle++;
  endtask

  // Reset at a random point of a cycle, with traffic offered while it is held
  task automatic apply_reset(input sq_vaddr_t boot_pc);
    int hold;
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    n_resets++;
    hold = $urandom_range(3, 1);
    repeat (hold) begin
      @(negedge clk);
      idle_inputs();
      alloc_valid = 1'b1;
      fetch_ready = 1'b1;
      #1;
      if (alloc_ready !== 1'b0 || fetch_valid !== 1'b0 || update.valid !== 1'b0 ||
          restore_valid !== 1'b0)
        fail("transfer offered in reset");
    end
    model_reset(boot_pc);
    @(negedge clk);
    rst_n = 1'b1;
    // Access in the first cycle after reset: the handshakes are still closed
    drive();
    alloc_valid = 1'b1;
    fetch_ready = 1'b1;
    #1;
    if (alloc_ready !== 1'b0 || fetch_valid !== 1'b0)
      fail("allocation or fetch open in the first cycle after reset");
    begin
      bit alloc_fire;
      bit fetch_fire;
      bit bypass;
      check(alloc_fire, fetch_fire, bypass);
      @(posedge clk);
      step_model(alloc_fire, fetch_fire, bypass);
      cycle++;
    end
    // Second cycle: block 0 is allocated and bypasses into fetch
    @(negedge clk);
    begin
      int saved_alloc;
      saved_alloc = p_alloc;
      p_alloc = 100;
      drive();
      p_alloc = saved_alloc;
    end
    fetch_ready = 1'b1;
    #1;
    if (alloc_ready !== 1'b1 || alloc_idx !== '0 || fetch_valid !== 1'b1 ||
        fetch_block.start_pc !== s0_pc || fetch_block.ftq_idx !== '0)
      fail("second cycle after reset does not allocate and bypass entry 0");
    begin
      bit alloc_fire;
      bit fetch_fire;
      bit bypass;
      check(alloc_fire, fetch_fire, bypass);
      @(posedge clk);
      step_model(alloc_fire, fetch_fire, bypass);
      cycle++;
    end
  endtask

  task automatic drain();
    stop_alloc = 1'b1;
    no_redirects = 1'b1;
    commit_stall = 1'b0;
    p_fetch = 100;
    p_commit = 100;
    p_pair = 100;
    for (int i = 0; i < 400 && (live.size() > 0 || i < 100); i++) run_cycle();
    foreach (pending[p]) begin
      if (pending[p].pd_valid) fail($sformatf("entry %0d never sent its update", pending[p].idx));
    end
    if (live.size() != 0) fail("blocks left uncommitted after the drain");
    stop_alloc   = 1'b0;
    no_redirects = 1'b0;
  endtask

  task automatic require(string name, int count, int minimum);
    $display("  %s: %0d", name, count);
    if (count < minimum)
      fail($sformatf("scenario %s seen %0d times, want %0d", name, count, minimum));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("FTQ unit test: %0d entries, %0d halfwords, seed %0d", Entries, Halfwords, seed);

    idle_inputs();
    p_alloc  = 85;
    p_fetch  = 70;
    p_commit = 60;
    p_pair = 50;
    model_reset(random_pc());
    repeat (3) @(negedge clk);
    apply_reset(random_pc());

    // Random traffic with commit stalls, fetch stalls and resets
    for (int i = 0; i < Cycles; i++) begin
      if (i % 1500 == 0) begin
        p_alloc  = $urandom_range(100, 40);
        p_fetch  = $urandom_range(100, 30);
        p_commit = $urandom_range(100, 20);
        p_pair = $urandom_range(100, 0);
      end
      if ($urandom_range(299) == 0) commit_stall = 1'b1;
      else if (commit_stall && $urandom_range(79) == 0) commit_stall = 1'b0;
      if (i % 8000 == 4000) apply_reset(random_pc());
      run_cycle();
    end
    drain();

    // Directed: FTQ full with a loop while commit stalls, the youngest block's next PC is S0's
    for (int i = 0; i < LoopBlocks; i++) loop_pc[i] = random_pc();
    apply_reset(loop_pc[0]);
    loop_mode = 1'b1;
    no_redirects = 1'b1;
    commit_stall = 1'b1;
    p_alloc = 100;
    p_fetch = 100;
    for (int i = 0; i < 3 * Entries; i++) run_cycle();
    if (live.size() != Entries) fail("loop did not fill the queue");
    commit_stall = 1'b0;
    p_commit = 50;
    p_pair = 50;
    for (int i = 0; i < 4 * Entries; i++) run_cycle();
    loop_mode = 1'b0;
    no_redirects = 1'b0;
    drain();

    $display("Scenarios:");
    require("bypass fetches", n_bypass, 100);
    require("allocations refused full", n_full, 20);
    require("mispredicts", n_kind[SqRedirMispredict], 20);
    require("replays", n_kind[SqRedirReplay], 20);
    require("traps", n_kind[SqRedirTrap], 20);
    require("restarts", n_kind[SqRedirRestart], 20);
    require("pre-decode redirects", n_predecode, 20);
    require("overrides", n_override, 20);
    require("override rewinds", n_rewind, 5);
    require("pre-decode and S2 same block", n_pd_s2_same, 1);
    require("pre-decode repairs of history alone", n_pd_repair, 5);
    require("empty blocks", n_empty, 5);
    require("blocks without update", n_no_summary, 5);
    require("updates", n_updates, 500);
    require("update target from S0", n_update_s0_target, 1);
    require("fetch next PC from S0", n_fetch_s0_next, 20);
    require("R4 probes", n_r4, 1);
    require("allocations ignored", n_alloc_ignored, 5);
    require("squashed entries", n_squashed, 100);
    require("commits", n_commits, 1000);
    require("double commits", n_pair_commits, 500);
    require("double commits beside a redirect", n_pair_redirects, 10);
    require("checked PC reads on lane 0", n_probe_lane[0], 5000);
    require("checked PC reads on lane 1", n_probe_lane[1], 5000);
    require("PC reads of one block on both lanes", n_probe_same, 100);
    require("PC reads of a block committed as sampled", n_probe_committed, 500);
    require("PC reads of a committed block still held", n_probe_pending, 500);
    require("PC reads of a block freed as sampled", n_probe_freed, 50);
    require("resets", n_resets, 3);
    require("restores", n_restores, 100);
    require("restores with a checked checkpoint", n_restore_meta, 50);
    require("restores with history bits", n_restore_bits, 20);
    require("restores with a return-stack action", n_restore_push, 10);
    require("restores from S2", n_restore_s2, 1);
    require("S2 writes parked", n_s2_parked, 50);
    require("checked restores from a parked write", n_restore_parked, 2);
    if (errors == 0) $display("PASS: FTQ unit test, %0d cycles", cycle);
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
