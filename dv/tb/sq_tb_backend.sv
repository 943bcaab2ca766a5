// Back-end model: follows the committed trace, checks every correct-path micro-op, resolves
// mispredictions after a random delay, injects replays, interrupts, faults and fences, and
// commits blocks in FTQ order. Wrong-path micro-ops are recognised by the trace and dropped.
module sq_tb_backend
  import sq_pkg::*;
  import sq_tb_pkg::*;
#(
    parameter int unsigned DecodeWidth = 8,
    parameter int unsigned FetchBytes  = 32,
    parameter int unsigned FtqEntries  = 48,
    parameter int unsigned CommitLanes = 2,
    parameter int unsigned PcReadLanes = 2
) (
    input logic clk_i,
    input logic rst_ni,
    output sq_vaddr_t boot_pc_o,

    input logic [DecodeWidth-1:0] uop_valid_i,
    input sq_uop_t [DecodeWidth-1:0] uop_i,
    output logic uop_ready_o,

    output logic redirect_valid_o,
    output sq_be_redirect_t redirect_o,
    output logic [CommitLanes-1:0] commit_valid_o,
    output sq_ftq_idx_t commit_idx_o,

    output sq_ftq_idx_t [PcReadLanes-1:0] pc_rd_idx_o,
    input  sq_vaddr_t   [PcReadLanes-1:0] pc_rd_start_i,
    input  sq_vaddr_t   [PcReadLanes-1:0] pc_rd_next_i,

    output logic fence_i_o,
    output logic sfence_vma_o,
    output sq_priv_e priv_o,
    output sq_satp_mode_e satp_mode_o,
    output sq_asid_t asid_o,

    input logic tlb_req_valid_i,
    input logic tlb_req_ready_i,
    input sq_tlb_req_t tlb_req_i,
    input logic tlb_rsp_valid_i,
    input logic axi_ar_valid_i,
    input logic axi_ar_ready_i,
    input sq_axi_ar_t axi_ar_i,
    input logic axi_r_valid_i,
    input logic axi_r_ready_i,
    input logic [AxiIdBits-1:0] axi_r_id_i,
    input logic axi_r_last_i
);

  localparam int unsigned Indices = 1 << FtqIdxBits;
  localparam u64_t PacketMask = u64_t'(FetchBytes - 1);
  localparam int WrongPathBlocks = 8;
  localparam int unsigned LineShift = 6;
  localparam int unsigned AxiIds = 1 << AxiIdBits;
  localparam int unsigned SameReadPerMille = 200;

  // The specification's redirect penalty limits
  localparam int UopcPenaltyLimit = 4;
  localparam int IcachePenaltyLimit = 8;

  // First edge at which the micro-op was offered, which differs from its transfer edge when the
  // back end was not ready
  typedef struct {
    sq_uop_t uop;
    longint unsigned cycle;
    longint unsigned offered;
  } arrival_t;

  // Path of a back-end redirect target
  typedef enum int {
    TargetUopc,
    TargetIcache,
    TargetOther
  } target_class_e;

  typedef struct {
    longint unsigned cycle;
    sq_redir_kind_e kind;
    int idx;
    u64_t target;
    target_class_e cls;
    string cause;
    int cycles;
    int ftq_held;
    bit edge_target;
  } penalty_t;

  // How the back end ends a fence.i
  typedef enum int {
    FenceRestartAfter,
    FenceRestartWith,
    FenceTrapWith
  } fence_end_e;

  // Why a cycle of the delivery window carried fewer correct micro-ops than the decode width
  typedef enum int {
    ShortNotReady,
    ShortWrongPath,
    ShortBackendRedirect,
    ShortPredecodeRedirect,
    ShortUopcMiss,
    ShortQueueEmpty,
    ShortBlockEnd,
    ShortCauses
  } short_cause_e;

  typedef struct {
    longint unsigned cycle;
    bit ready;
    int offered;
    bit dropping;
    bit recovering;
    bit predecode;
  } edge_note_t;

  typedef struct {
    longint unsigned cycle;
    bit hit;
  } block_arrival_t;

  // Checked correct-path micro-op of a block not yet committed
  typedef struct {
    int idx;
    int offset;
    int trace_index;
    int count;
    u64_t pc;
    int len_hw;
    sq_uop_class_e cls;
    bit stub;
  } record_t;

  typedef struct {
    bit valid;
    int idx;
    int unsigned generation;
  } pc_read_t;

  sq_tb_rng rng;
  sq_tb_rng lane_rng;
  sq_ref_pkg::sq_ref_model ref_model;
  sq_ref_pkg::sq_gshare_model gshare_model;

  // Stream position and history
  arrival_t inbound[$];
  record_t records[$];
  int expect_index;
  int head;
  int youngest;
  bit must_advance;
  int last_offset;
  int inject_floor;
  int last_named;
  int stores_applied;
  bit expect_stub;
  u64_t resume_pc;

  // FTQ start PCs known to the model
  bit pc_known[Indices];
  u64_t pc_start[Indices];
  int unsigned pc_generation[Indices];
  pc_read_t read_issued[PcReadLanes];
  pc_read_t read_waiting[PcReadLanes];

  // Redirect decided and not yet sampled
  bit window;
  bit scheduled;
  longint unsigned scheduled_cycle;
  sq_be_redirect_t scheduled_redirect;
  bit scheduled_return;
  bit scheduled_sfence;
  bit fence_pending;
  bit context_pending;
  sq_asid_t next_asid;
  sq_satp_mode_e next_mode;

  // fence.i whose interrupt waits for the next micro-op delivered
  bit fence_trap_wait;
  int fence_idx;
  int fence_offset;

  int commits;

  // Back-end redirects sampled at this edge and in the run of follow-ups it belongs to
  bit redirect_this_edge;
  bit follow_up_scheduled;
  int burst_run;

  // End of test
  bit ended;
  int end_idx;
  bit done;

  // Previous offer, for the stability check
  logic [DecodeWidth-1:0] offered_valid_q;
  sq_uop_t [DecodeWidth-1:0] offered_q;
  logic offer_stalled_q;

  // Statistics
  longint unsigned cycle;
  longint unsigned progress_cycle;
  longint unsigned uop_transfers;
  longint unsigned uops_checked;
  longint unsigned uops_dropped;
  longint unsigned insns_checked;
  longint unsigned blocks_committed;
  longint unsigned redirects_sent;
  longint unsigned redirects_by_kind[4];
  longint unsigned mispredicts_cond;
  bit cond_mispredicted[int];
  longint unsigned loop_exits_model;
  longint unsigned loop_exits_lost;
  longint unsigned mispredicts_return;
  longint unsigned mispredicts_indirect;
  longint unsigned faults_handled;
  longint unsigned interrupts;
  longint unsigned fences;
  longint unsigned sfences;
  longint unsigned fused;
  int penalties_uopc[$];
  int penalties_icache[$];
  int penalties_other[$];
  penalty_t penalties_over[$];
  int penalties_edge_cfi[$];
  int penalties_edge_other[$];
  bit penalty_armed;
  int penalty_idx;
  u64_t penalty_target;
  int penalty_held[$];
  int commit_sampled;
  int committed_held;
  bit wrong_path_bases[u64_t];
  longint unsigned penalty_start;
  time penalty_since;
  sq_redir_kind_e penalty_kind;
  longint unsigned delivery_start;
  longint unsigned delivery_count;
  bit delivery_started;

  // Offer on the port not yet taken
  bit offer_waiting;
  longint unsigned offer_cycle;

  // Translations and refills seen at the ports, by page and by physical line
  bit tlb_open;
  sq_vpn_t tlb_open_vpn;
  longint unsigned tlb_done[sq_vpn_t];
  u64_t refill_lines[AxiIds][$];
  int refills_open[u64_t];
  longint unsigned refill_done[u64_t];

  // Delivery window
  edge_note_t edge_notes[$];
  longint unsigned delivered_at[longint unsigned];
  block_arrival_t block_arrivals[$];
  longint unsigned predecode_seen;
  longint unsigned reset_cycle;
  longint unsigned insns_at_reset;
  longint unsigned youngest_arrival;
  int hit_waits[$];
  time edge_time;
  time clock_period;
  time quiet_since;

  function automatic int age(int idx);
    return int'(sq_ftq_age(FtqIdxBits'(idx), FtqIdxBits'(head), FtqEntries));
  endfunction

  function automatic int next_index(int idx);
    return int'(sq_ftq_next(FtqIdxBits'(idx), FtqEntries));
  endfunction

  function automatic u64_t uop_pc(sq_uop_t uop);
    u64_t base = pc_start[uop.ftq_idx] & ~PacketMask;
    return base + u64_t'(longint'(2 * int'(uop.offset)));
  endfunction

  function automatic string describe(sq_uop_t uop);
    return $sformatf(
        "ftq %0d offset %0d cls %s insn %h len %0d imm %h exc %s",
        uop.ftq_idx,
        int'(uop.offset),
        uop.cls.name(),
        uop.insn,
        uop.len_hw,
        uop.imm,
        uop.exc.name()
    );
  endfunction

  function automatic void reset_model();
    sq_tb_setup();
    if (rng == null) rng = new(64'hbac0 + 64'(knobs.seed));

    // Commit pairs and PC read lanes draw from a stream of their own, so that the other
    // decisions of a row keep the sequence they had with one lane
    if (lane_rng == null) lane_rng = new(64'h1a9e + 64'(knobs.seed));
    inbound.delete();
    records.delete();
    expect_index = 0;
    head = 0;
    youngest = 0;
    must_advance = 0;
    last_offset = -2;
    inject_floor = 0;
    last_named = -1;
    stores_applied = 0;
    expect_stub = 0;
    foreach (pc_known[i]) begin
      pc_known[i] = 0;
      pc_generation[i]++;
    end
    foreach (read_issued[lane]) begin
      read_issued[lane].valid  = 0;
      read_waiting[lane].valid = 0;
    end
    window = 0;
    scheduled = 0;
    scheduled_sfence = 0;
    fence_pending = 0;
    context_pending = 0;
    fence_trap_wait = 0;
    follow_up_scheduled = 0;
    burst_run = 0;
    ended = 0;
    done = 0;
    penalty_armed = 0;
    committed_held = 0;
    wrong_path_bases.delete();
    delivery_started = 0;
    delivery_count = 0;
    offer_waiting = 0;
    tlb_open = 0;
    tlb_done.delete();
    foreach (refill_lines[i]) refill_lines[i].delete();
    refills_open.delete();
    refill_done.delete();
    edge_notes.delete();
    delivered_at.delete();
    block_arrivals.delete();
    hit_waits.delete();
    quiet_since = sq_tb_uopc_pkg::now();
    uop_transfers = 0;
    redirects_sent = 0;
    blocks_committed = 0;
    progress_cycle = cycle;
    reset_cycle = cycle;
    insns_at_reset = insns_checked;
    ref_model = new(FetchBytes == 16);
    gshare_model = new(FetchBytes == 16);
    ref_model.set_enables(model_enables());
    sq_tb_ref_time_pkg::reset_models(FetchBytes == 16, model_enables());
    mispredicts_cond = 0;
    cond_mispredicted.delete();
    loop_exits_model = 0;
    loop_exits_lost = 0;
    mispredicts_return = 0;
    mispredicts_indirect = 0;
    sq_tb_pred_pkg::reset_expectations();
    pagemap.build(image, touched_pages, code_lines, memory, rng, knobs);
  endfunction

  // The reference runs every predictor unless the row's CTRL knob turns one off
  function automatic int unsigned model_enables();
    return knobs.ctrl;
  endfunction

  // CFI kind of the trace instruction that ends a record
  function automatic sq_cfi_e record_kind(record_t record);
    int t = record.trace_index + record.count - 1;
    int unsigned insn = trace.insns[t].rvc ? (trace.insns[t].insn & 'hffff) : trace.insns[t].insn;
    return sq_ref_pkg::sq_ref_cfi_kind(insn, trace.insns[t].rvc);
  endfunction

  function automatic bit record_returns(record_t record);
    sq_cfi_e kind = record_kind(record);
    return kind == SqCfiRet || kind == SqCfiRetCall;
  endfunction

  // Return and indirect mispredicts by the kind of the redirected trace instruction
  function automatic void count_target_mispredict(record_t record);
    sq_cfi_e kind = record_kind(record);
    if (record_returns(record)) mispredicts_return++;
    if (kind == SqCfiInd || kind == SqCfiIndCall) mispredicts_indirect++;
  endfunction

  // Decide a back-end redirect; arrivals are dropped until it is sampled
  function automatic void decide(sq_redir_kind_e kind, int idx, int offset, bit taken, u64_t target,
                                 int unsigned delay);
    window = 1;
    scheduled = 1;
    scheduled_cycle = cycle + delay;
    scheduled_redirect.kind = kind;
    scheduled_redirect.ftq_idx = FtqIdxBits'(idx);
    scheduled_redirect.offset = OffsetBits'(offset);
    scheduled_redirect.taken = taken;
    scheduled_redirect.target = sq_vaddr_t'(target);
    scheduled_return = 0;
    youngest = idx;
    inbound.delete();

    // Mapping and context changes ride on redirects, so nothing fetched before them is delivered
    if (rng.range(0, 99) < knobs.sfence_pct) begin
      scheduled_sfence = 1;
      if (pagemap.translate && touched_pages.size() > 0) begin
        u64_t page = touched_pages[rng.range(0, touched_pages.size()-1)];
        if ((page << 12) != StubPc) begin
          if (rng.chance(500)) void'(pagemap.move_page(page << 12, memory));
          else if (rng.chance(300)) pagemap.revoke(page << 12);
        end
      end
    end
    if (pagemap.translate && rng.range(0, 99) < knobs.ctx_pct) begin
      context_pending = 1;
      next_asid = sq_asid_t'(rng.range(0, 65535));
      next_mode = satp_mode_o;
      if (knobs.translate == 1 && rng.chance(300)) begin
        next_mode = (satp_mode_o == SqSatpSv39) ? SqSatpSv48 : SqSatpSv39;
      end
    end
  endfunction

  function automatic void apply_stores_through(int last_index);
    for (int t = stores_applied; t <= last_index; t++) begin
      for (int s = 0; s < trace.insns[t].store_count; s++) begin
        sq_tb_store_t store = trace.stores[trace.insns[t].first_store+s];
        memory.write(pagemap.to_physical(store.addr), store.size, store.data);
        sq_tb_uopc_pkg::code_store(pagemap.to_physical(store.addr));
      end
    end
    if (last_index + 1 > stores_applied) stores_applied = last_index + 1;
  endfunction

  // Trace position of the block's first instruction, for the predictor checkers; a trap stub
  // takes the position of the instruction that follows it
  function automatic void note_commit(int idx);
    int position = expect_index;
    bit empty = records.size() == 0 || records[0].idx != idx;
    foreach (records[i]) begin
      if (!records[i].stub) begin
        position = records[i].trace_index;
        break;
      end
    end
    sq_tb_pred_pkg::block_committed(idx, position, empty);
  endfunction

  function automatic void commit_block(int idx);
    longint unsigned exits_before;
    if (knobs.verbose != 0) $display("SQ-TB cycle %0d: commit block %0d", cycle, idx);
    if (idx != head) sq_tb_error($sformatf("model commit order broken at %0d", idx));
    note_commit(idx);
    ref_model.set_enables(sq_tb_block_ctrl(idx));
    while (records.size() > 0 && records[0].idx == idx) begin
      record_t record = records.pop_front();
      if (inject_floor > 0) inject_floor--;
      if (record.stub) continue;
      apply_stores_through(record.trace_index + record.count - 1);
      for (int t = record.trace_index; t < record.trace_index + record.count; t++) begin
        sq_tb_pred_pkg::insn_committed(t, pc_start[idx]);
        exits_before = ref_model.lpsc.loop_exit_right;
        ref_model.commit_insn(trace.insns[t].pc, trace.insns[t].insn, trace.insns[t].rvc,
                              trace.successor(t));

        // Loop exits that the model predicted right, and whether the design mispredicted them
        if (ref_model.lpsc.loop_exit_right != exits_before) begin
          loop_exits_model++;
          if (cond_mispredicted.exists(t)) loop_exits_lost++;
        end
        gshare_model.commit_insn(trace.insns[t].pc, trace.insns[t].insn, trace.insns[t].rvc,
                                 trace.successor(t));
      end
      sq_tb_ref_time_pkg::run_committed(idx, record.trace_index, record.count);
    end
    pc_known[idx] = 0;
    pc_generation[idx]++;
    head = next_index(idx);
    blocks_committed++;

    // After an early commit the next block to deliver is the new head
    if (idx == youngest) begin
      youngest = head;
      last_offset = -2;
    end
    progress_cycle = cycle;
  endfunction

  function automatic void redirect_sampled(sq_be_redirect_t redirect);
    int k = int'(redirect.ftq_idx);
    if (knobs.verbose != 0) begin
      $display("SQ-TB cycle %0d: redirect %s block %0d offset %0d taken %0d target %h", cycle,
               redirect.kind.name(), k, int'(redirect.offset), redirect.taken, redirect.target);
    end
    for (int i = 0; i < Indices; i++) begin
      if (i < FtqEntries && age(i) > age(k)) begin
        pc_known[i] = 0;
        pc_generation[i]++;
      end
    end
    window = 0;
    must_advance = 1;
    youngest = k;
    last_named = k;
    redirects_sent++;
    quiet_since = sq_tb_uopc_pkg::now();
    sq_tb_pred_pkg::redirect_sampled(expect_index);
    redirects_by_kind[int'(redirect.kind)]++;
    if (redirect.kind == SqRedirMispredict && scheduled_return) begin
      sq_tb_cover_pkg::sq_tb_cover_return_mispredict();
    end
    if (sq_tb_cover_pkg::sq_tb_cover_fused_edge(pagemap.to_physical(u64_t'(redirect.target)),
                                                FetchBytes)) begin
      sq_tb_cover_pkg::sq_tb_cover_hit(sq_tb_cover_pkg::CoverFusedEdgeRedirect);
    end
    penalty_armed = 1;
    penalty_idx = k;
    penalty_target = redirect.target;
    penalty_held.delete();
    penalty_start = cycle;
    penalty_since = sq_tb_uopc_pkg::now();
    penalty_kind  = redirect.kind;
    note_wrong_path(k);
  endfunction

  // Packet bases that the first blocks after the redirected one were looked up at shortly before:
  // the wrong path entered them at their base. The age limit keeps out indices that were last
  // used by blocks already committed.
  function automatic void note_wrong_path(int k);
    wrong_path_bases.delete();
    foreach (sq_tb_uopc_pkg::recent_lookups[i]) begin
      automatic int idx = int'(sq_tb_uopc_pkg::recent_lookups[i].ftq_idx);
      if (idx < FtqEntries && age(idx) > age(k) && age(idx) <= age(k) + WrongPathBlocks) begin
        wrong_path_bases[sq_tb_uopc_pkg::recent_lookups[i].start_pc] = 1'b1;
      end
    end
  endfunction

  function automatic bit fields_match(sq_uop_t uop, sq_tb_expect_t e);
    bit ok = (uop.cls == e.cls) && (uop.insn == e.insn) && (uop.len_hw == e.len_hw) &&
        (uop.exc == e.exc);
    if (e.check_imm) ok = ok && (uop.imm == e.imm);
    if (e.check_regs) begin
      ok = ok && (uop.rd_valid == e.rd_valid) && (uop.rs1_valid == e.rs1_valid) &&
          (uop.rs2_valid == e.rs2_valid) && (uop.rs3_valid == e.rs3_valid);
      if (e.rd_valid) ok = ok && (uop.rd_fp == e.rd_fp);
      if (e.rs1_valid) ok = ok && (uop.rs1_fp == e.rs1_fp);
      if (e.rs2_valid) ok = ok && (uop.rs2_fp == e.rs2_fp);
    end else if (e.rd_valid) begin
      ok = ok && uop.rd_valid;
    end
    return ok;
  endfunction

  function automatic string describe_expect(sq_tb_expect_t e);
    return $sformatf(
        "cls %s insn %h len %0d imm %h exc %s rd %0d%0d rs1 %0d%0d rs2 %0d%0d rs3 %0d",
        e.cls.name(),
        e.insn,
        e.len_hw,
        e.imm,
        e.exc.name(),
        e.rd_valid,
        e.rd_fp,
        e.rs1_valid,
        e.rs1_fp,
        e.rs2_valid,
        e.rs2_fp,
        e.rs3_valid
    );
  endfunction

  function automatic bit executable(u64_t pc, int len_hw);
    return pagemap.fetch_outcome(pc, priv_o, satp_mode_o) == SqExcNone &&
        pagemap.fetch_outcome(pc + u64_t'(2 * (len_hw - 1)), priv_o, satp_mode_o) == SqExcNone;
  endfunction

  // Resynchronise after a front-end error by replaying the offending micro-op
  function automatic void resync(sq_uop_t uop, u64_t target);
    if (age(int'(uop.ftq_idx)) >= FtqEntries) return;
    decide(SqRedirReplay, int'(uop.ftq_idx), int'(uop.offset), 1'b0, target, 0);
  endfunction

  // The micro-op after a correct-path micro-op is not the trace successor
  function automatic void wrong_successor(sq_uop_t uop, u64_t pc, u64_t expected_pc);
    record_t previous;
    if (uop.cls != SqUopException && !executable(pc, int'(uop.len_hw))) begin
      sq_tb_error(
          $sformatf(
          "wrong-path micro-op at %h from a page without execute permission: %s", pc, describe(uop)
          ));
    end
    if (must_advance || records.size() == 0 || records[$].stub) begin
      sq_tb_error($sformatf(
                  "micro-op at %h after a redirect, expected %h: %s", pc, expected_pc, describe(uop)
                  ));
      resync(uop, expected_pc);
      return;
    end
    previous = records[$];
    if (sq_tb_is_cfi(previous.cls)) begin
      bit taken = expected_pc != previous.pc + u64_t'(2 * previous.len_hw);
      if (previous.cls == SqUopBranch) begin
        mispredicts_cond++;
        cond_mispredicted[previous.trace_index+previous.count-1] = 1'b1;
        sq_tb_ref_time_pkg::design_mispredict(previous.trace_index + previous.count - 1);
      end
      count_target_mispredict(previous);
      sq_tb_pred_pkg::cfi_mispredicted(previous.trace_index + previous.count - 1);
      decide(SqRedirMispredict, previous.idx, previous.offset, taken, expected_pc, rng.range(
             0, knobs.mispredict_delay));
      scheduled_return = record_returns(previous);
    end else begin
      if (!sq_tb_serializes(previous.cls)) begin
        sq_tb_error($sformatf(
                    "%s at %h is not a CFI but was followed by %h, expected %h: %s",
                    previous.cls.name(),
                    previous.pc,
                    pc,
                    expected_pc,
                    describe(
                        uop
                    )
                    ));
      end
      decide(SqRedirRestart, previous.idx, previous.offset, 1'b0, expected_pc, rng.range(
             0, knobs.mispredict_delay));
      inject_floor = records.size();
    end
  endfunction

  // A refill of the physical line in flight after the redirect edge, or ended at or after it
  function automatic bit refilled_since(u64_t vaddr);
    u64_t line = pagemap.to_physical(vaddr) >> LineShift;
    if (refills_open.exists(line) && refills_open[line] > 0) return 1'b1;
    return refill_done.exists(line) && refill_done[line] >= penalty_start;
  endfunction

  function automatic bit translated_since(u64_t vaddr);
    sq_vpn_t vpn = sq_vpn_t'(vaddr >> PageBits);
    if (tlb_open && tlb_open_vpn == vpn) return 1'b1;
    return tlb_done.exists(vpn) && tlb_done[vpn] >= penalty_start;
  endfunction

  // A row's knob may tighten a limit, never loosen it
  function automatic int penalty_limit(target_class_e cls);
    int unsigned bound;
    case (cls)
      TargetUopc: begin
        if ($value$plusargs("uopc_penalty_max=%d", bound) && int'(bound) < UopcPenaltyLimit)
          return int'(bound);
        return UopcPenaltyLimit;
      end
      TargetIcache: begin
        if ($value$plusargs("icache_penalty_max=%d", bound) && int'(bound) < IcachePenaltyLimit)
          return int'(bound);
        return IcachePenaltyLimit;
      end
      default: return -1;
    endcase
  endfunction

  function automatic int uopc_penalty_limit();
    return penalty_limit(TargetUopc);
  endfunction

  function automatic int icache_penalty_limit();
    return penalty_limit(TargetIcache);
  endfunction

  function automatic string target_class_name(target_class_e cls);
    case (cls)
      TargetUopc: return "micro-op cache hit";
      TargetIcache: return "instruction-cache hit";
      default: return "other";
    endcase
  endfunction

  // FTQ entries held when block k + j of the target path is first due, in cycle j after the
  // redirect. Committed blocks still hold their entries until the FTQ frees them, at most one per
  // cycle and at the earliest in the cycle after the commit, so a run of commit pairs leaves a
  // backlog. We count the fewest entries that rule allows, so a target is excused as FTQ full
  // only when the FTQ was surely full.
  function automatic void note_ftq_held();
    if (!penalty_armed || penalty_held.size() >= int'(FtqEntries)) return;
    penalty_held.push_back(age(penalty_idx) + penalty_held.size() + 1 + committed_held);
  endfunction

  // First correct micro-op after a back-end redirect, in block idx. The target goes by the path of
  // its own block, the first one allocated after the named block, also when its first micro-op
  // comes with the next block (a straddling target). A translation or a refill of its lines seen
  // at the ports since the redirect puts it in the third class, which has no limit. So do a fetch
  // fault and an FTQ that was full when one of the blocks up to idx was due, because that block
  // then waits for a commit.
  function automatic void measure_penalty(int idx, u64_t pc, int len_hw, longint unsigned offered,
                                          bit fault);
    penalty_t sample;
    u64_t last_byte = pc + u64_t'(2 * len_hw - 1);
    int target_idx = next_index(penalty_idx);
    int blocks = age(idx) - age(penalty_idx);
    bit ftq_full = 0;
    int limit;
    if (!penalty_armed) return;
    penalty_armed = 0;
    sample.cycle = penalty_start;
    sample.kind = penalty_kind;
    sample.idx = target_idx;
    sample.target = penalty_target;
    sample.cycles = int'(offered - penalty_start);
    sample.ftq_held = 0;
    for (int j = 0; j < blocks && j < penalty_held.size(); j++) begin
      if (penalty_held[j] > sample.ftq_held) sample.ftq_held = penalty_held[j];
      if (penalty_held[j] >= int'(FtqEntries)) ftq_full = 1;
    end
    sample.edge_target = (penalty_target & PacketMask) == PacketMask - 1 && len_hw == 2 &&
        pc == penalty_target;
    sample.cls = TargetOther;
    sample.cause = "";
    if (fault) sample.cause = "fetch fault";
    else if (ftq_full) sample.cause = "FTQ full";
    else if (translated_since(pc) || translated_since(last_byte)) sample.cause = "ITLB miss";
    else if (sq_tb_uopc_pkg::first_lookup_hit(target_idx, penalty_target, penalty_since))
      sample.cls = TargetUopc;
    else if (refilled_since(pc) || refilled_since(last_byte) ||
             sq_tb_uopc_pkg::icache_missed_since(pc, penalty_since) ||
             sq_tb_uopc_pkg::icache_missed_since(last_byte, penalty_since))
      sample.cause = "instruction-cache miss";
    else sample.cls = TargetIcache;

    case (sample.cls)
      TargetUopc: penalties_uopc.push_back(sample.cycles);
      TargetIcache: penalties_icache.push_back(sample.cycles);
      default: penalties_other.push_back(sample.cycles);
    endcase
    if (sample.edge_target && sample.cls != TargetOther) begin
      if (records.size() > 0 && records[$].pc == pc && sq_tb_is_cfi(records[$].cls))
        penalties_edge_cfi.push_back(sample.cycles);
      else penalties_edge_other.push_back(sample.cycles);
    end
    limit = penalty_limit(sample.cls);
    if (limit >= 0 && sample.cycles > limit) penalties_over.push_back(sample);
    if (knobs.verbose != 0) begin
      $display("SQ-TB cycle %0d: redirect penalty %0d cycles from %0d, %s %s, FTQ %0d held%s%s",
               cycle, sample.cycles, penalty_start, target_class_name(sample.cls), sample.cause,
               sample.ftq_held, $sformatf(", blocks %0d to %0d", target_idx, idx),
               sample.edge_target ? ", edge target" : "");
    end
  endfunction

  // Redirects of one class over its limit, and the worst of them
  function automatic string penalty_overs(target_class_e cls);
    int count = 0;
    int worst = 0;
    foreach (penalties_over[i]) begin
      if (penalties_over[i].cls != cls) continue;
      count++;
      if (penalties_over[i].cycles > worst) worst = penalties_over[i].cycles;
    end
    return $sformatf("%0d %s over %0d (worst %0d)", count, target_class_name(cls),
                     penalty_limit(cls), worst);
  endfunction

  function automatic bit over_uopc_class(int i);
    return penalties_over[i].cls == TargetUopc;
  endfunction

  function automatic string penalty_summary();
    return {penalty_overs(TargetUopc), ", ", penalty_overs(TargetIcache)};
  endfunction

  function automatic string describe_penalty(penalty_t sample);
    return $sformatf(
        "redirect at cycle %0d (%s) to FTQ %0d target %h, %s: %0d cycles, limit %0d (%0d %s)",
        sample.cycle,
        sample.kind.name(),
        sample.idx,
        sample.target,
        target_class_name(sample.cls),
        sample.cycles,
        penalty_limit(sample.cls),
        sample.ftq_held,
        "FTQ entries held at most"
    );
  endfunction

  function automatic string short_cause_name(int cause);
    case (short_cause_e'(cause))
      ShortNotReady: return "back end not ready";
      ShortWrongPath: return "wrong path";
      ShortBackendRedirect: return "back-end redirect recovery";
      ShortPredecodeRedirect: return "pre-decode redirect recovery";
      ShortUopcMiss: return "queue empty, next block missed the micro-op cache";
      ShortQueueEmpty: return "queue empty, next block hit the micro-op cache";
      ShortBlockEnd: return "block shorter than decode width";
      default: return "unknown";
    endcase
  endfunction

  // Micro-ops per cycle over the delivery window, and the cause of every short cycle. An empty
  // cycle goes by the block that ends the gap, unless a redirect explains it.
  function automatic void delivery_profile(output longint unsigned histogram[],
                                           output longint unsigned causes[]);
    longint unsigned window_end = delivery_start + knobs.delivery_cycles;
    bit predecode_pending = 0;
    int next_block = 0;
    histogram = new[DecodeWidth + 1];
    causes = new[ShortCauses];
    foreach (histogram[i]) histogram[i] = 0;
    foreach (causes[i]) causes[i] = 0;
    foreach (edge_notes[i]) begin
      automatic edge_note_t note = edge_notes[i];
      automatic int delivered;
      automatic short_cause_e cause;
      if (note.cycle < delivery_start || note.cycle >= window_end) continue;
      delivered = delivered_at.exists(note.cycle) ? int'(delivered_at[note.cycle]) : 0;
      if (note.predecode) predecode_pending = 1;
      histogram[delivered]++;
      if (delivered < int'(DecodeWidth)) begin
        if (!note.ready) cause = ShortNotReady;
        else if (note.dropping || (delivered > 0 && note.offered > delivered))
          cause = ShortWrongPath;
        else if (delivered > 0) cause = ShortBlockEnd;
        else if (note.recovering) cause = ShortBackendRedirect;
        else if (predecode_pending) cause = ShortPredecodeRedirect;
        else begin
          while (next_block < block_arrivals.size() &&
                 block_arrivals[next_block].cycle <= note.cycle)
            next_block++;
          if (next_block < block_arrivals.size() && !block_arrivals[next_block].hit)
            cause = ShortUopcMiss;
          else cause = ShortQueueEmpty;
        end
        causes[cause]++;
      end
      if (delivered > 0) predecode_pending = 0;
    end
  endfunction

  function automatic void accept_record(sq_uop_t uop, u64_t pc, int trace_index, int count,
                                        bit stub, longint unsigned arrival_cycle,
                                        longint unsigned offered_cycle);
    record_t record;
    time hit_stamp;
    bit new_block = records.size() == 0 || records[$].idx != int'(uop.ftq_idx);
    if (knobs.verbose != 0)
      $display("SQ-TB cycle %0d: checked %h %s", arrival_cycle, pc, describe(uop));

    // Cycles from a micro-op cache hit to the port, when no redirect or stall came in between
    if ((records.size() == 0 || records[$].idx != int'(uop.ftq_idx)) && clock_period != 0 &&
        sq_tb_uopc_pkg::last_lookup(uop.ftq_idx, pc_start[uop.ftq_idx], hit_stamp) &&
        hit_stamp > quiet_since) begin
      hit_waits.push_back(int'((edge_time - hit_stamp) / clock_period) -
                          int'(cycle - arrival_cycle));
    end
    record.idx = int'(uop.ftq_idx);
    record.offset = int'(uop.offset);
    record.trace_index = trace_index;
    record.count = count;
    record.pc = pc;
    record.len_hw = int'(uop.len_hw);
    record.cls = uop.cls;
    record.stub = stub;
    records.push_back(record);
    youngest = record.idx;
    youngest_arrival = arrival_cycle;
    must_advance = 0;
    last_offset = record.offset;
    progress_cycle = cycle;
    uops_checked++;
    measure_penalty(record.idx, pc, record.len_hw, offered_cycle, 1'b0);
    if (delivery_started && arrival_cycle >= delivery_start &&
        arrival_cycle < delivery_start + knobs.delivery_cycles) begin
      delivery_count++;
      if (delivered_at.exists(arrival_cycle)) delivered_at[arrival_cycle]++;
      else delivered_at[arrival_cycle] = 1;
      if (new_block) begin
        block_arrival_t block;
        time stamp;
        block.cycle = arrival_cycle;
        block.hit = sq_tb_uopc_pkg::last_lookup(uop.ftq_idx, pc_start[uop.ftq_idx], stamp);
        block_arrivals.push_back(block);
      end
    end

    // The correct path's first micro-op in such a packet is its edge instruction
    if (wrong_path_bases.exists(pc_start[record.idx])) begin
      if (record.offset == -1) begin
        sq_tb_cover_pkg::sq_tb_cover_hit(sq_tb_cover_pkg::CoverEdgeAfterWrongPath);
      end
      wrong_path_bases.delete(pc_start[record.idx]);
    end
  endfunction

  // Check one delivered micro-op against the trace
  function automatic void check(arrival_t arrival);
    sq_uop_t uop = arrival.uop;
    int idx = int'(uop.ftq_idx);
    u64_t pc = uop_pc(uop);
    u64_t start = pc_start[idx];
    u64_t expected_pc;
    sq_tb_expect_t e;
    int count;

    // FTQ order
    if (age(idx) >= FtqEntries) begin
      sq_tb_error($sformatf(
                  "micro-op from FTQ index %0d outside the allocated range (head %0d)", idx, head));
    end else if (age(idx) < age(youngest)) begin
      sq_tb_error($sformatf(
                  "micro-op from block %0d after block %0d: %s", idx, youngest, describe(uop)));
    end else if (age(idx) == age(youngest)) begin
      if (must_advance) begin
        sq_tb_error($sformatf(
                    "block %0d delivered a micro-op after the redirect that ended it: %s",
                    idx,
                    describe(
                        uop
                    )
                    ));
      end else if (int'(uop.offset) <= last_offset) begin
        sq_tb_error($sformatf(
                    "offsets out of order in block %0d: %0d after %0d", idx, uop.offset, last_offset
                    ));
      end
    end else if (age(idx) - age(youngest) > 2) begin
      sq_tb_error($sformatf(
                  "blocks %0d to %0d delivered nothing before block %0d", youngest + 1, idx - 1, idx
                  ));
    end
    if (uop.offset == -1 && (start & PacketMask) != 0) begin
      sq_tb_error($sformatf(
                  "edge micro-op in block %0d that starts inside its packet at %h", idx, start));
    end else if (uop.offset != -1 && pc < start) begin
      sq_tb_error($sformatf("micro-op at %h before its block start %h", pc, start));
    end

    // Trap handler stub
    if (expect_stub) begin
      if (pc == StubPc && uop.cls == SqUopSystem && uop.insn == MretInsn) begin
        accept_record(uop, pc, -1, 0, 1, arrival.cycle, arrival.offered);
        expect_stub = 0;
        decide(SqRedirRestart, idx, int'(uop.offset), 1'b1, resume_pc, rng.range(
               0, knobs.mispredict_delay));
        inject_floor = records.size();
      end else begin
        sq_tb_error($sformatf(
                    "expected the trap handler at %h, got %h: %s", StubPc, pc, describe(uop)));
        resync(uop, StubPc);
      end
      return;
    end

    // End of program
    expected_pc = (expect_index < trace.insns.size()) ? trace.insns[expect_index].pc : trace.end_pc;
    if (pc != expected_pc) begin
      wrong_successor(uop, pc, expected_pc);
      return;
    end
    if (expect_index >= trace.insns.size()) begin
      ended = 1;
      end_idx = idx;
      youngest = idx;
      progress_cycle = cycle;
      return;
    end

    // Fetch fault at the expected instruction
    if (uop.cls == SqUopException && uop.exc != SqExcIllegal) begin
      sq_exc_e first_half = pagemap.fetch_outcome(pc, priv_o, satp_mode_o);
      sq_exc_e second_half = trace.insns[expect_index].rvc ? SqExcNone : pagemap.fetch_outcome(
          pc + 2, priv_o, satp_mode_o
      );
      sq_exc_e expected_exc = (first_half != SqExcNone) ? first_half : second_half;
      logic [31:0] expected_imm = (first_half == SqExcNone && second_half != SqExcNone) ? 2 : 0;
      if (expected_exc == SqExcNone) begin
        sq_tb_error($sformatf(
                    "fetch fault at %h where the page is executable: %s", pc, describe(uop)));
        resync(uop, pc);
        return;
      end
      if (uop.exc != expected_exc || uop.imm != expected_imm) begin
        sq_tb_error($sformatf(
                    "fetch fault at %h: expected %s imm %0d, got %s",
                    pc,
                    expected_exc.name(),
                    expected_imm,
                    describe(
                        uop
                    )
                    ));
      end
      faults_handled++;
      progress_cycle = cycle;
      measure_penalty(idx, pc, int'(uop.len_hw), arrival.offered, 1'b1);
      pagemap.repair(pc + u64_t'(expected_imm));
      expect_stub = 1;
      resume_pc   = pc;
      sq_tb_ref_time_pkg::restart_at(expect_index);
      decide(SqRedirTrap, idx, int'(uop.offset), 1'b1, StubPc, rng.range(0, knobs.mispredict_delay
             ));
      scheduled_sfence = 1;
      return;
    end

    // Ordinary or fused micro-op
    count = 1;
    if (uop.cls == SqUopFusedLi || uop.cls == SqUopFusedCall) begin
      count = 2;
      if (expect_index + 1 >= trace.insns.size() ||
          trace.insns[expect_index+1].pc != pc + trace.length_bytes(
              expect_index
          ) || !sq_tb_fuse(
              trace.insns[expect_index].insn,
              trace.insns[expect_index].rvc,
              trace.insns[expect_index+1].insn,
              trace.insns[expect_index+1].rvc,
              e
          )) begin
        sq_tb_error($sformatf(
                    "fused micro-op at %h over a pair that does not fuse: %s", pc, describe(uop)));
        e = sq_tb_expect(trace.insns[expect_index].insn, trace.insns[expect_index].rvc);
        count = 1;
      end else begin
        fused++;
      end
    end else begin
      e = sq_tb_expect(trace.insns[expect_index].insn, trace.insns[expect_index].rvc);
    end
    if (!fields_match(uop, e)) begin
      sq_tb_error($sformatf(
                  "micro-op at %h differs from the trace\n  expected %s\n  got      %s",
                  pc,
                  describe_expect(
                      e
                  ),
                  describe(
                      uop
                  )
                  ));
    end
    if (!executable(pc, int'(uop.len_hw))) begin
      sq_tb_error($sformatf("micro-op at %h delivered from a page without execute permission", pc));
    end
    accept_record(uop, pc, expect_index, count, 0, arrival.cycle, arrival.offered);
    expect_index += count;
    insns_checked += count;
    // The window opens with the next whole cycle, so that its first cycle is not counted short
    if (knobs.delivery_after != 0 && !delivery_started && expect_index >= knobs.delivery_after)
    begin
      delivery_started = 1;
      delivery_start   = arrival.cycle + 1;
    end

    // fence.i: make the older stores visible, flush, and restart after it
    if (e.cls == SqUopFenceI) begin
      apply_stores_through(expect_index - 1);
      fences++;
      sq_tb_ref_time_pkg::restart_at(expect_index);
      case (fence_end())
        FenceRestartWith: begin
          fence_pending = 1;
          decide(SqRedirRestart, idx, int'(uop.offset), 1'b0, trace.successor(expect_index - 1), 0);
        end
        FenceTrapWith: wait_for_interrupt(idx, int'(uop.offset));
        default: begin
          fence_pending = 1;
          decide(SqRedirRestart, idx, int'(uop.offset), 1'b0, trace.successor(expect_index - 1),
                 1 + rng.range(0, knobs.mispredict_delay));
        end
      endcase
      inject_floor = records.size();
    end
  endfunction

  // fence_redirect_pct and fence_trap_pct share one draw, which rows without them never make
  function automatic fence_end_e fence_end();
    int unsigned draw;
    if (knobs.fence_redirect_pct == 0 && knobs.fence_trap_pct == 0) return FenceRestartAfter;
    draw = rng.range(0, 99);
    if (draw < knobs.fence_trap_pct) return FenceTrapWith;
    if (draw < knobs.fence_trap_pct + knobs.fence_redirect_pct) return FenceRestartWith;
    return FenceRestartAfter;
  endfunction

  // An interrupt taken after fence.i waits for the next micro-op delivered, which the front end
  // may have fetched before the flush. Its Trap names that micro-op and goes out with the pulse.
  function automatic void wait_for_interrupt(int idx, int offset);
    arrival_t waiting[$] = inbound;
    window   = 1;
    youngest = idx;
    inbound.delete();
    fence_trap_wait = 1;
    fence_idx = idx;
    fence_offset = offset;
    expect_stub = 1;
    resume_pc = trace.successor(expect_index - 1);
    interrupts++;
    foreach (waiting[i]) if (fence_trap_wait) trap_after_fence(waiting[i].uop);
  endfunction

  function automatic void trap_after_fence(sq_uop_t uop);
    int idx = int'(uop.ftq_idx);
    if (age(idx) >= FtqEntries || age(idx) < age(fence_idx)) return;
    if (idx == fence_idx && int'(uop.offset) <= fence_offset) return;
    fence_trap_wait = 0;
    fence_pending   = 1;
    decide(SqRedirTrap, idx, int'(uop.offset), 1'b1, StubPc, 0);
  endfunction

  // replay_even: name the block of the last back-end redirect again while it has uncommitted
  // micro-ops, else a recent block of even FTQ index
  function automatic int pick_even(int first);
    int candidates[$];
    if (last_named >= 0 && last_named % 2 == 0) begin
      for (int i = records.size() - 1; i >= inject_floor; i--) begin
        if (records[i].idx == last_named && !records[i].stub) return i;
      end
    end
    for (int i = first; i < records.size(); i++) begin
      if (records[i].idx % 2 == 0) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[rng.range(0, candidates.size() - 1)];
  endfunction

  // Replay or interrupt naming a recent correct-path micro-op, sampled delay cycles after the next
  // edge
  function automatic bit inject(bit trap, int unsigned delay = 0);
    int first = (records.size() > 8) ? records.size() - 8 : 0;
    int pick;
    record_t victim;
    if (first < inject_floor) first = inject_floor;
    if (first >= records.size()) return 0;
    pick   = rng.range(first, records.size() - 1);
    if (knobs.replay_even != 0) pick = pick_even(first);
    if (pick < 0) return 0;
    victim = records[pick];
    if (victim.stub) return 0;
    while (records.size() > pick) void'(records.pop_back());
    expect_index = victim.trace_index;
    sq_tb_ref_time_pkg::restart_at(expect_index);
    if (trap) begin
      expect_stub = 1;
      resume_pc   = victim.pc;
      interrupts++;
      decide(SqRedirTrap, victim.idx, victim.offset, 1'b1, StubPc, delay);
    end else begin
      decide(SqRedirReplay, victim.idx, victim.offset, 1'b0, victim.pc, delay);
    end
    return 1;
  endfunction

  // burst_pct: a back-end redirect is followed by a replay, or one time in four an interrupt, of a
  // recent micro-op that it left standing, 1 to burst_gap_max cycles later, up to burst_max
  // redirects in a run. Gaps of 1 and 2 meet the cycles in which S0 reads whatever the update
  // queues hold, 3 the S2 result of the first redirect's target and 4 its pre-decode check. The
  // follow-up squashes the stub of a trap that is still to come, but never follows a fence.i
  // whose interrupt waits for a micro-op.
  function automatic void follow_up();
    bit stub_due = expect_stub;
    int unsigned gap_max = (knobs.burst_gap_max > 0) ? knobs.burst_gap_max : 1;
    if (knobs.burst_pct == 0 || burst_run >= int'(knobs.burst_max) || fence_trap_wait) return;
    if (rng.range(0, 99) >= knobs.burst_pct) return;
    expect_stub = 0;
    if (inject(rng.range(0, 3) == 0, rng.range(0, gap_max - 1))) begin
      follow_up_scheduled = 1;
    end else begin
      expect_stub = stub_due;
    end
  endfunction

  // commit_early=N: the youngest delivered block is also committed N cycles after its last
  // micro-op arrived when that micro-op is a jal, as a back end does that retires a block before
  // the next one arrives. Pre-decode has checked the jal's target by then, so no redirect can
  // name the block any more.
  function automatic bit youngest_complete(int idx);
    if (knobs.commit_early == 0 || window || must_advance || ended || expect_stub) return 0;
    if (idx != youngest || records.size() == 0) return 0;
    if (records[$].idx != youngest || records[$].stub || records[$].cls != SqUopJal) return 0;
    return cycle >= youngest_arrival + knobs.commit_early;
  endfunction

  // A block may commit once a younger block has delivered, or under commit_early, and after the
  // end of the program every block up to the last one commits
  function automatic bit resolved(int idx);
    if (ended) return age(idx) <= age(end_idx);
    return age(idx) < age(youngest) || youngest_complete(idx);
  endfunction

  // Blocks to commit in the next cycle, from the head on
  function automatic int commit_count();
    int count;
    if (ended) count = (head == next_index(end_idx)) ? 0 : 1;
    else count = (resolved(head) && rng.range(0, 99) < knobs.commit_pct) ? 1 : 0;
    if (count == 1 && CommitLanes > 1 && resolved(next_index(head)) &&
        lane_rng.range(0, 99) < knobs.commit_pair_pct)
      count = 2;
    return count;
  endfunction

  // A single read goes to a random free lane, so that every lane serves reads of its own
  function automatic int free_lane();
    int lanes[$];
    foreach (read_issued[lane]) if (!read_issued[lane].valid) lanes.push_back(lane);
    if (lanes.size() == 0) return -1;
    if (lanes.size() == 1) return lanes[0];
    return lanes[lane_rng.range(0, lanes.size() - 1)];
  endfunction

  function automatic void issue_read(int idx);
    int lane = free_lane();
    if (lane < 0) return;
    read_issued[lane].valid = 1;
    read_issued[lane].idx = idx;
    read_issued[lane].generation = pc_generation[idx];
  endfunction

  function automatic bit read_in_flight(int idx);
    foreach (read_issued[lane]) begin
      if (read_issued[lane].valid && read_issued[lane].idx == idx) return 1;
      if (read_waiting[lane].valid && read_waiting[lane].idx == idx) return 1;
    end
    return 0;
  endfunction

  // The idle lane sometimes names the block of the busy one, and both lanes must then return the
  // same start and next PC
  function automatic void issue_same_read();
    int busy = read_issued[0].valid ? 0 : 1;
    int idle = 1 - busy;
    read_issued[idle] = read_issued[busy];
  endfunction

  function automatic void check_same_reads();
    localparam int Last = PcReadLanes - 1;
    pc_read_t read = read_waiting[0];
    if (PcReadLanes < 2 || !read.valid || !read_waiting[Last].valid) return;
    if (read_waiting[Last].idx != read.idx || read.generation != pc_generation[read.idx]) return;
    sq_tb_cover_pkg::sq_tb_cover_hit(sq_tb_cover_pkg::CoverPcReadSame);
    if (pc_rd_start_i[0] != pc_rd_start_i[Last] || pc_rd_next_i[0] != pc_rd_next_i[Last]) begin
      sq_tb_error($sformatf(
                  "PC read lanes differ on block %0d: start %h and %h, next %h and %h",
                  read.idx,
                  pc_rd_start_i[0],
                  pc_rd_start_i[Last],
                  pc_rd_next_i[0],
                  pc_rd_next_i[Last]
                  ));
    end
  endfunction

  // Two lanes that read consecutive blocks in one cycle: the older block's next PC is the younger
  // block's start PC
  function automatic void check_next_reads();
    foreach (read_waiting[older]) begin
      foreach (read_waiting[younger]) begin
        automatic pc_read_t first = read_waiting[older];
        automatic pc_read_t second = read_waiting[younger];
        if (!first.valid || !second.valid || second.idx != next_index(first.idx)) continue;
        if (first.generation != pc_generation[first.idx]) continue;
        if (second.generation != pc_generation[second.idx]) continue;
        sq_tb_cover_pkg::sq_tb_cover_hit(sq_tb_cover_pkg::CoverPcReadNext);
        if (pc_rd_next_i[older] != pc_rd_start_i[younger]) begin
          sq_tb_error($sformatf(
                      "next PC %h of block %0d on lane %0d differs from start PC %h of block %0d",
                      pc_rd_next_i[older],
                      first.idx,
                      older,
                      pc_rd_start_i[younger],
                      second.idx
                      ));
        end
      end
    end
  endfunction

  function automatic int reads_issued();
    int count = 0;
    foreach (read_issued[lane]) count += int'(read_issued[lane].valid);
    return count;
  endfunction

  initial begin
    cycle = 0;
    foreach (pc_generation[i]) pc_generation[i] = 0;
    foreach (redirects_by_kind[i]) redirects_by_kind[i] = 0;
    faults_handled = 0;
    interrupts = 0;
    fences = 0;
    sfences = 0;
    fused = 0;
    predecode_seen = 0;
    uops_dropped = 0;
    sq_tb_cover_pkg::sq_tb_cover_watch(sq_tb_cover_pkg::CoverFenceIMeetsRedirect);
    insns_checked = 0;
    uops_checked = 0;
    sq_tb_cover_pkg::sq_tb_cover_watch(sq_tb_cover_pkg::CoverFusedEdgeRedirect);
    if (CommitLanes > 1) begin
      sq_tb_cover_pkg::sq_tb_cover_watch(sq_tb_cover_pkg::CoverCommitPair);
      sq_tb_cover_pkg::sq_tb_cover_watch(sq_tb_cover_pkg::CoverCommitPairRedirect);
    end
    if (PcReadLanes > 1) begin
      sq_tb_cover_pkg::sq_tb_cover_watch(sq_tb_cover_pkg::CoverPcReadPair);
      sq_tb_cover_pkg::sq_tb_cover_watch(sq_tb_cover_pkg::CoverPcReadSame);
      sq_tb_cover_pkg::sq_tb_cover_watch(sq_tb_cover_pkg::CoverPcReadNext);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uop_ready_o <= 1'b0;
      redirect_valid_o <= 1'b0;
      redirect_o <= '0;
      commit_valid_o <= '0;
      commit_idx_o <= '0;
      pc_rd_idx_o <= '0;
      fence_i_o <= 1'b0;
      sfence_vma_o <= 1'b0;
      priv_o <= (knobs.translate != 0) ? SqPrivS : SqPrivM;
      satp_mode_o <= (knobs.translate == 2) ? SqSatpSv48 :
          (knobs.translate == 1) ? SqSatpSv39 : SqSatpBare;
      asid_o <= sq_asid_t'(knobs.seed);
      boot_pc_o <= sq_vaddr_t'(trace.entry_pc);
      offered_valid_q <= '0;
      offer_stalled_q <= 1'b0;
      reset_model();
    end else begin
      cycle++;

      clock_period = sq_tb_uopc_pkg::now() - edge_time;
      edge_time = sq_tb_uopc_pkg::now();
      if (!uop_ready_o) quiet_since = edge_time;

      // Commits and PC reads that this edge samples
      commit_sampled = $countones(commit_valid_o);
      committed_held = ((committed_held > 0) ? committed_held - 1 : 0) + commit_sampled;
      if (commit_sampled == int'(CommitLanes) && CommitLanes > 1) begin
        sq_tb_cover_pkg::sq_tb_cover_hit(sq_tb_cover_pkg::CoverCommitPair);
        if (redirect_valid_o)
          sq_tb_cover_pkg::sq_tb_cover_hit(sq_tb_cover_pkg::CoverCommitPairRedirect);
      end
      for (int lane = 0; lane < CommitLanes; lane++) begin
        if (commit_valid_o[lane])
          commit_block((lane == 0) ? int'(commit_idx_o) : next_index(int'(commit_idx_o)));
      end
      foreach (read_waiting[lane]) begin
        automatic pc_read_t read = read_waiting[lane];
        if (read.valid && read.generation == pc_generation[read.idx]) begin
          pc_known[read.idx] = 1;
          pc_start[read.idx] = u64_t'(pc_rd_start_i[lane]);
        end
      end
      check_same_reads();
      check_next_reads();
      foreach (read_waiting[lane]) begin
        read_waiting[lane] = read_issued[lane];
        read_issued[lane].valid = 0;
      end

      // Offer stability while the back end is not ready
      if (offer_stalled_q) begin
        for (int lane = 0; lane < DecodeWidth; lane++) begin
          if (offered_valid_q[lane] && (!uop_valid_i[lane] || uop_i[lane] !== offered_q[lane])) begin
            sq_tb_error($sformatf("micro-op lane %0d changed while the back end was not ready", lane
                        ));
          end
        end
      end
      for (int lane = 1; lane < DecodeWidth; lane++) begin
        if (uop_valid_i[lane] && !uop_valid_i[lane-1])
          sq_tb_error($sformatf("micro-op valid lanes not packed: %b", uop_valid_i));
      end
      offer_stalled_q <= (|uop_valid_i) && !uop_ready_o && !redirect_valid_o;
      offered_valid_q <= uop_valid_i;
      offered_q <= uop_i;

      // Ports that tell a redirect target's path
      if (tlb_rsp_valid_i && tlb_open) begin
        tlb_done[tlb_open_vpn] = cycle;
        tlb_open = 0;
      end
      if (tlb_req_valid_i && tlb_req_ready_i) begin
        tlb_open = 1;
        tlb_open_vpn = tlb_req_i.vpn;
      end
      if (axi_ar_valid_i && axi_ar_ready_i) begin
        automatic u64_t line = u64_t'(axi_ar_i.addr) >> LineShift;
        refill_lines[axi_ar_i.id].push_back(line);
        if (refills_open.exists(line)) refills_open[line]++;
        else refills_open[line] = 1;
      end
      if (axi_r_valid_i && axi_r_ready_i && axi_r_last_i && refill_lines[axi_r_id_i].size() > 0)
      begin
        automatic u64_t line = refill_lines[axi_r_id_i].pop_front();
        refills_open[line]--;
        refill_done[line] = cycle;
      end

      // Delivery window notes, taken before this edge's transfers and redirect are handled
      if (knobs.delivery_after != 0 &&
          (!delivery_started || cycle < delivery_start + knobs.delivery_cycles)) begin
        edge_note_t note;
        note.cycle = cycle;
        note.ready = uop_ready_o;
        note.offered = $countones(uop_valid_i);
        note.dropping = window;
        note.recovering = penalty_armed;
        note.predecode = sq_tb_cover_pkg::predecode_redirects != predecode_seen;
        edge_notes.push_back(note);
        while (!delivery_started && edge_notes.size() > 64) void'(edge_notes.pop_front());
      end
      predecode_seen = sq_tb_cover_pkg::predecode_redirects;

      // An offer that waits for the back end keeps its first edge
      if (!(|uop_valid_i)) offer_waiting = 0;
      else if (!offer_waiting) begin
        offer_waiting = 1;
        offer_cycle   = cycle;
      end

      // Transfers at this edge
      if (uop_ready_o) begin
        for (int lane = 0; lane < DecodeWidth; lane++) begin
          if (uop_valid_i[lane]) begin
            arrival_t arrival;
            uop_transfers++;
            if (fence_trap_wait) trap_after_fence(uop_i[lane]);
            if (window || ended) begin
              uops_dropped++;
            end else begin
              arrival.uop = uop_i[lane];
              arrival.cycle = cycle;
              arrival.offered = offer_cycle;
              inbound.push_back(arrival);
            end
          end
        end
      end

      if (uop_ready_o || redirect_valid_o) offer_waiting = 0;

      // Redirect that this edge samples
      if (redirect_valid_o && fence_i_o)
        sq_tb_cover_pkg::sq_tb_cover_hit(sq_tb_cover_pkg::CoverFenceIMeetsRedirect);
      redirect_this_edge = redirect_valid_o;
      if (redirect_valid_o) begin
        burst_run = follow_up_scheduled ? burst_run + 1 : 1;
        follow_up_scheduled = 0;
        redirect_sampled(redirect_o);
      end
      note_ftq_held();

      // Check what can be checked
      while (inbound.size() > 0 && !window && !ended) begin
        automatic int idx = int'(inbound[0].uop.ftq_idx);
        if (!pc_known[idx]) begin
          if (!read_in_flight(idx)) issue_read(idx);
          break;
        end
        check(inbound.pop_front());
      end
      foreach (inbound[i]) begin
        automatic int idx = int'(inbound[i].uop.ftq_idx);
        if (reads_issued() == int'(PcReadLanes)) break;
        if (!pc_known[idx] && !read_in_flight(idx)) issue_read(idx);
      end
      if (PcReadLanes > 1 && reads_issued() == int'(PcReadLanes))
        sq_tb_cover_pkg::sq_tb_cover_hit(sq_tb_cover_pkg::CoverPcReadPair);
      else if (PcReadLanes > 1 && reads_issued() == 1 && lane_rng.chance(SameReadPerMille))
        issue_same_read();

      // Injected events
      if (!window && !expect_stub && !ended && records.size() > 0) begin
        if (knobs.replay_rate != 0 && rng.chance(knobs.replay_rate)) void'(inject(0));
        else if (knobs.trap_rate != 0 && rng.chance(knobs.trap_rate)) void'(inject(1));
      end
      if (redirect_this_edge && !window && !ended && records.size() > 0) follow_up();

      // Drive the next cycle
      redirect_valid_o <= 1'b0;
      fence_i_o <= 1'b0;
      sfence_vma_o <= 1'b0;
      // A redirect scheduled with no delay goes out with the pulse
      if (fence_pending) begin
        fence_i_o <= 1'b1;
        fence_pending = 0;
      end
      if (scheduled && cycle >= scheduled_cycle) begin
        redirect_valid_o <= 1'b1;
        redirect_o <= scheduled_redirect;
        scheduled = 0;
        if (scheduled_sfence) begin
          sfence_vma_o <= 1'b1;
          sfences++;
          scheduled_sfence = 0;
        end
        if (context_pending) begin
          asid_o <= next_asid;
          satp_mode_o <= next_mode;
          context_pending = 0;
        end
      end

      commit_valid_o <= '0;
      commits = commit_count();
      if (ended && commits == 0) done = 1;
      for (int lane = 0; lane < commits; lane++) commit_valid_o[lane] <= 1'b1;
      if (commits > 0) commit_idx_o <= FtqIdxBits'(head);

      foreach (read_issued[lane]) begin
        if (read_issued[lane].valid) pc_rd_idx_o[lane] <= FtqIdxBits'(read_issued[lane].idx);
      end
      uop_ready_o <= !ended && (rng.range(0, 99) < knobs.ready_pct);

      if (!done && cycle - progress_cycle > knobs.watchdog) begin
        $fatal(1, "SQ-TB: no progress for %0d cycles (trace position %0d of %0d, head %0d)",
               knobs.watchdog, expect_index, trace.insns.size(), head);
      end
    end
  end

  // Nothing taken or offered in reset
  always @(posedge clk_i) begin
    if (!rst_ni && (|uop_valid_i)) sq_tb_error("micro-op valid during reset");
  end

endmodule
