// Unit testbench of the loop predictor: directed cases, then random loop traffic, against a model
module tb;
  import sq_pkg::*;
  import tb_loop_pkg::*;

  parameter bit Small = 1'b0;
  parameter int unsigned RandomCycles = 150000;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int unsigned Entries = Cfg.LoopEntries;
  localparam int unsigned FtqEntries = Cfg.FtqEntries;
  localparam int unsigned PacketBytes = Cfg.FetchBytes;
  localparam int unsigned PacketHw = PacketBytes / 2;
  localparam int unsigned LastHw = PacketHw - 1;

  logic clk;
  logic rst_n;
  logic enable;
  logic lookup_valid;
  sq_vaddr_t lookup_pc;
  logic [PacketHw-1:0] lookup_use;
  logic [PacketHw-1:0] lookup_conf;
  logic [PacketHw-1:0] lookup_dir;
  logic stage;
  logic forward_valid;
  logic advance_valid;
  sq_ftq_ptr_t s2_ptr;
  sq_pred_t s2_pred;
  sq_loop_meta_t s2_meta;
  logic restore_valid;
  sq_ftq_ptr_t restore_ptr;
  sq_loop_meta_t restore_meta;
  sq_vaddr_t restore_pc;
  sq_hw_t restore_end;
  logic restore_taken;
  logic restore_empty;
  logic retire_valid;
  sq_ftq_ptr_t retire_ptr;
  sq_pred_update_t update;
  sq_ftq_ptr_t youngest_ptr;
  logic [1:0] perf_right;
  logic [1:0] perf_wrong;
  logic [1:0] perf_lost;
  logic [LoopEntryBits:0] perf_desync;

  sq_loop #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enable_i       (enable),
      .lookup_valid_i (lookup_valid),
      .lookup_pc_i    (lookup_pc),
      .lookup_use_o   (lookup_use),
      .lookup_conf_o  (lookup_conf),
      .lookup_dir_o   (lookup_dir),
      .stage_i        (stage),
      .forward_valid_i(forward_valid),
      .advance_valid_i(advance_valid),
      .s2_ptr_i       (s2_ptr),
      .s2_pred_i      (s2_pred),
      .s2_meta_o      (s2_meta),
      .restore_valid_i(restore_valid),
      .restore_ptr_i  (restore_ptr),
      .restore_meta_i (restore_meta),
      .restore_pc_i   (restore_pc),
      .restore_end_i  (restore_end),
      .restore_taken_i(restore_taken),
      .restore_empty_i(restore_empty),
      .retire_valid_i (retire_valid),
      .retire_ptr_i   (retire_ptr),
      .update_i       (update),
      .youngest_ptr_i (youngest_ptr),
      .perf_right_o   (perf_right),
      .perf_wrong_o   (perf_wrong),
      .perf_lost_o    (perf_lost),
      .perf_desync_o  (perf_desync)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  loop_model model;
  loop_in_t in;
  sq_ftq_ptr_t alloc_ptr;
  bit enable_state;

  int unsigned errors;
  int unsigned checks;
  int unsigned cycles;
  string test_name;

  // What the design gave: the S2 selection of the BPU from its registered S1 results, and the
  // S2 metadata of the last cycle
  logic [PacketHw-1:0] held_use;
  logic [PacketHw-1:0] held_conf;
  logic [PacketHw-1:0] held_dir;
  int unsigned held_start;
  logic [1:0] seen_use;
  logic [1:0] seen_dir;
  sq_loop_meta_t seen_meta;
  int unsigned seen_desync;
  logic [1:0] perf_right_seen;
  logic [1:0] perf_wrong_seen;
  int unsigned dut_right;
  int unsigned dut_wrong;
  int unsigned dut_lost;
  int unsigned dut_desync;
  int unsigned dut_used;

  // The first few mismatches of each test are printed, and every test's count at the end
  int unsigned test_errors[string];

  function automatic void fail(string message);
    errors++;
    if (!test_errors.exists(test_name)) test_errors[test_name] = 0;
    test_errors[test_name]++;
    if (test_errors[test_name] <= 10)
      $display("MISMATCH %s cycle %0d: %s", test_name, cycles, message);
  endfunction

  function automatic void expect_true(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // FTQ pointers with their wrap bit
  function automatic sq_ftq_ptr_t ptr_next(sq_ftq_ptr_t ptr);
    sq_ftq_ptr_t next;
    next.phase = ptr.phase;
    next.idx = ptr.idx + 1'b1;
    if (ptr.idx == FtqIdxBits'(FtqEntries - 1)) begin
      next.phase = !ptr.phase;
      next.idx = '0;
    end
    return next;
  endfunction

  function automatic sq_ftq_ptr_t ptr_prev(sq_ftq_ptr_t ptr);
    sq_ftq_ptr_t prev;
    prev.phase = ptr.phase;
    prev.idx = ptr.idx - 1'b1;
    if (ptr.idx == '0) begin
      prev.phase = !ptr.phase;
      prev.idx = FtqIdxBits'(FtqEntries - 1);
    end
    return prev;
  endfunction

  function automatic sq_ftq_ptr_t take_ptr();
    sq_ftq_ptr_t ptr;
    ptr = alloc_ptr;
    alloc_ptr = ptr_next(alloc_ptr);
    return ptr;
  endfunction

  function automatic sq_br_slot_t [1:0] one_branch(int unsigned offset);
    sq_br_slot_t [1:0] slots;
    slots = '0;
    slots[0].valid = 1'b1;
    slots[0].offset = sq_hw_t'(offset);
    slots[0].kind = SqCfiBranch;
    return slots;
  endfunction

  function automatic sq_pred_t pred_of(sq_br_slot_t [1:0] slots, bit taken, int unsigned end_offset);
    sq_pred_t pred;
    pred = '0;
    pred.taken = taken;
    pred.end_offset = sq_hw_t'(end_offset);
    pred.slots = slots;
    return pred;
  endfunction

  // Idle values of every input, with fields under a low valid left random
  function automatic void clear_inputs();
    in.lookup_valid = 1'b0;
    in.stage = 1'b0;
    in.s2_valid = 1'b0;
    in.advance_valid = 1'b0;
    in.restore_valid = 1'b0;
    in.retire_valid = 1'b0;
    in.update = '0;
    in.lookup_pc = {$urandom, $urandom};
    in.s2_ptr = $bits(in.s2_ptr)'($urandom);
    in.s2_pred = $bits(in.s2_pred)'({$urandom, $urandom, $urandom});
    in.restore_ptr = $bits(in.restore_ptr)'($urandom);
    in.restore_meta = $bits(in.restore_meta)'({$urandom, $urandom, $urandom});
    in.restore_pc = {$urandom, $urandom};
    in.restore_end = 4'($urandom);
    in.restore_taken = 1'($urandom);
    in.restore_empty = 1'($urandom);
    in.retire_ptr = 7'($urandom);
  endfunction

  task automatic drive_inputs();
    in.enable = enable_state;
    in.youngest = ptr_prev(alloc_ptr);
    enable = in.enable;
    lookup_valid = in.lookup_valid;
    lookup_pc = in.lookup_pc;
    stage = in.stage;
    forward_valid = in.s2_valid;
    advance_valid = in.advance_valid;
    s2_ptr = in.s2_ptr;
    s2_pred = in.s2_pred;
    restore_valid = in.restore_valid;
    restore_ptr = in.restore_ptr;
    restore_meta = in.restore_meta;
    restore_pc = in.restore_pc;
    restore_end = in.restore_end;
    restore_taken = in.restore_taken;
    restore_empty = in.restore_empty;
    retire_valid = in.retire_valid;
    retire_ptr = in.retire_ptr;
    update = in.update;
    youngest_ptr = in.youngest;
  endtask

  // S2 metadata against the model's, other_dir aside (the BPU fills it). An entry number needs a
  // hit, the leading slot's fields a hit there and a record's fields its valid bit. The direction
  // of a leading slot whose prediction was not there is left open by the specification.
  function automatic bit meta_differs(sq_loop_meta_t seen, sq_loop_meta_t expected);
    bit bad;
    bad = seen.hit !== expected.hit;
    for (int s = 0; s < 2; s++) if (expected.hit[s] && seen.entry[s] !== expected.entry[s]) bad = 1;
    if (expected.hit[expected.slot] &&
        (seen.slot !== expected.slot || seen.confident !== expected.confident ||
         seen.avail !== expected.avail || seen.used !== expected.used))
      bad = 1;
    if (expected.hit[expected.slot] && expected.avail && seen.dir !== expected.dir) bad = 1;
    for (int i = 0; i < 2; i++) begin
      if (seen.cp[i].valid !== expected.cp[i].valid) bad = 1;
      if (!expected.cp[i].valid) continue;
      if (seen.cp[i].entry !== expected.cp[i].entry || seen.cp[i].spec !== expected.cp[i].spec ||
          seen.cp[i].in_sync !== expected.cp[i].in_sync ||
          seen.cp[i].exit_seen !== expected.cp[i].exit_seen)
        bad = 1;
    end
    return bad;
  endfunction

  // BPU's S2 selection from the registered S1 results: slot 1 yields to a confident entry on
  // slot 0
  function automatic void select_s2(sq_pred_t pred, output logic [1:0] use_slot,
                                    output logic [1:0] dir);
    bit [1:0] bound;
    use_slot = '0;
    dir = '0;
    bound = '0;
    for (int s = 0; s < 2; s++) begin
      if (!pred.slots[s].valid || pred.slots[s].kind != SqCfiBranch ||
          int'(pred.slots[s].offset) < int'(held_start))
        continue;
      bound[s] = 1'b1;
      use_slot[s] = held_use[pred.slots[s].offset];
      dir[s] = held_dir[pred.slots[s].offset];
    end
    if (bound[0] && held_conf[pred.slots[0].offset]) use_slot[1] = 1'b0;
  endfunction

  function automatic void check_s2(bit count);
    lookup_out_t expected;
    expected = model.bind_s2(in, count);
    select_s2(in.s2_pred, seen_use, seen_dir);
    seen_meta = s2_meta;
    if (!in.s2_valid) return;
    checks++;
    if (meta_differs(s2_meta, expected.meta) || seen_use !== expected.use_slot ||
        (seen_use & seen_dir) !== (expected.use_slot & expected.dir))
      fail($sformatf(
           "S2 ptr %0d:%0d slots %p: use %b dir %b meta (%s), expected use %b dir %b meta (%s)",
           in.s2_ptr.phase,
           in.s2_ptr.idx,
           in.s2_pred.slots,
           seen_use,
           seen_dir,
           meta_text(s2_meta),
           expected.use_slot,
           expected.dir,
           meta_text(expected.meta)
           ));
  endfunction

  // S1 results after the model's step, which forwards the cycle's S2 advance
  function automatic void check_s1();
    bit bad;
    if (!in.lookup_valid) return;
    checks++;
    bad = 0;
    for (int h = int'(model.s1_start); h < int'(PacketHw); h++) begin
      if (lookup_use[h] !== model.s1_use(h) || lookup_conf[h] !== model.s1_view[h].confident)
        bad = 1;
      // The direction of a halfword that does not predict is left open by the specification
      if (model.s1_view[h].predicts && lookup_dir[h] !== model.s1_view[h].dir) bad = 1;
    end
    if (bad) begin
      string expected_text;
      expected_text = "";
      for (int h = PacketHw - 1; h >= int'(model.s1_start); h--)
        expected_text = {expected_text, $sformatf("%0d:%b%b%b ", h, model.s1_use(h),
                                                  model.s1_view[h].confident,
                                                  model.s1_view[h].dir)};
      fail($sformatf("S1 pc %h: use %b conf %b dir %b, expected (use conf dir) %s", in.lookup_pc,
                     lookup_use, lookup_conf, lookup_dir, expected_text));
    end
  endfunction

  function automatic string describe_update();
    sq_pred_update_t u;
    u = in.update;
    if (!in.retire_valid || !u.valid) return "no update";
    return $sformatf(
        "retire %0d:%0d pc %h cfi %b/%0d/%0d %b/%0d/%0d end %0d taken %b br %b slots %b/%0d/%0d %b/%0d/%0d tage %b%b loop (%s)",
        in.retire_ptr.phase, in.retire_ptr.idx, u.pc, u.pd.cfi[0].valid, u.pd.cfi[0].offset,
        u.pd.cfi[0].kind, u.pd.cfi[1].valid, u.pd.cfi[1].offset, u.pd.cfi[1].kind, u.end_offset,
        u.taken, u.br_taken, u.pred_slots[0].valid, u.pred_slots[0].offset, u.pred_slots[0].kind,
        u.pred_slots[1].valid, u.pred_slots[1].offset, u.pred_slots[1].kind, u.meta.tage[1].taken,
        u.meta.tage[0].taken, meta_text(u.meta.loop));
  endfunction

  // Inputs of each cycle between +trace_from and +trace_to, for debug
  int unsigned trace_from;
  int unsigned trace_to;

  function automatic void trace_cycle();
    string line;
    line = $sformatf("trace %0d: recent %0d %0d", cycles, model.recent[0], model.recent[1]);
    if (in.lookup_valid)
      line = {line, $sformatf(" | S1 %h stage %b -> use %b conf %b dir %b", in.lookup_pc,
                              in.stage, lookup_use, lookup_conf, lookup_dir)};
    if (in.s2_valid)
      line = {line, $sformatf(" | S2 %0d:%0d advance %b taken %b end %0d slots %b/%0d %b/%0d -> %s",
                              in.s2_ptr.phase, in.s2_ptr.idx, in.advance_valid, in.s2_pred.taken,
                              in.s2_pred.end_offset, in.s2_pred.slots[0].valid,
                              in.s2_pred.slots[0].offset, in.s2_pred.slots[1].valid,
                              in.s2_pred.slots[1].offset, meta_text(s2_meta))};
    if (in.restore_valid)
      line = {line, $sformatf(" | restore %0d:%0d pc %h end %0d taken %b empty %b meta %s",
                              in.restore_ptr.phase, in.restore_ptr.idx, in.restore_pc,
                              in.restore_end, in.restore_taken, in.restore_empty,
                              meta_text(in.restore_meta))};
    if (in.retire_valid) line = {line, " | ", describe_update()};
    line = {line, $sformatf(" | youngest %0d:%0d", in.youngest.phase, in.youngest.idx)};
    $display("%s", line);
  endfunction

  // S2 half of a cycle: inputs driven, the S2 selection and metadata checked
  task automatic s2_phase();
    drive_inputs();
    #1;
    check_s2(1'b0);
  endtask

  // Rest of the cycle: every input driven, every output checked, model and design step
  task automatic finish_cycle();
    perf_out_t expected;
    drive_inputs();
    #1;
    check_s2(1'b1);
    if (in.s2_valid && s2_meta.used) dut_used++;
    if (cycles >= trace_from && cycles <= trace_to) trace_cycle();
    expected = model.step(in);
    check_s1();
    checks++;
    if (perf_right !== expected.right || perf_wrong !== expected.wrong ||
        perf_lost !== expected.lost || perf_desync !== (LoopEntryBits + 1)'(expected.desync))
      fail($sformatf(
           "perf right %b wrong %b lost %b desync %0d, expected %b %b %b %0d (%s)",
           perf_right,
           perf_wrong,
           perf_lost,
           perf_desync,
           expected.right,
           expected.wrong,
           expected.lost,
           expected.desync,
           describe_update()
           ));
    if (in.stage) begin
      held_use = lookup_use;
      held_conf = lookup_conf;
      held_dir = lookup_dir;
      held_start = model.start_of(in.lookup_pc);
    end
    seen_desync = perf_desync;
    perf_right_seen = perf_right;
    perf_wrong_seen = perf_wrong;
    dut_right += $countones(perf_right);
    dut_wrong += $countones(perf_wrong);
    dut_lost += $countones(perf_lost);
    dut_desync += perf_desync;
    @(negedge clk);
    cycles++;
    clear_inputs();
  endtask

  // Every cycle runs in the process below, which the cases ask for cycles. The simulator inlines
  // a task at each of its calls, and the hundreds of calls of the directed cases made the build
  // slow when each of them held a whole cycle.
  typedef enum int {
    CycleDirected,
    CycleEngine,
    CycleHandBlock
  } cycle_mode_e;

  cycle_mode_e cycle_mode;
  int unsigned cycles_requested;

  task automatic run_cycles(cycle_mode_e mode, int unsigned count);
    cycle_mode = mode;
    cycles_requested = cycles + count;
    wait (cycles == cycles_requested);
  endtask

  task automatic cycle();
    run_cycles(CycleDirected, 1);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed stimulus: blocks of one or two conditional branches, retired in order from a queue.
  // A block takes a cycle in S1 and the next in S2.

  typedef struct {
    sq_ftq_ptr_t ptr;
    sq_vaddr_t pc;
    sq_br_slot_t [1:0] slots;
    sq_pd_summary_t pd;
    bit taken;
    int unsigned end_offset;
    bit empty;
    sq_loop_meta_t meta;
  } hand_block_t;

  hand_block_t hand_q[$];
  sq_ftq_ptr_t last_ptr;
  bit pipe_full;
  hand_block_t pipe_block;

  task automatic do_reset();
    rst_n = 1'b0;
    clear_inputs();
    alloc_ptr = '0;
    enable_state = 1'b1;
    arm_pending = 1'b0;
    hand_q.delete();
    pipe_full = 1'b0;
    drive_inputs();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model.reset();
  endtask

  localparam sq_vaddr_t PcA = 48'h0000_1234_5600;
  localparam sq_vaddr_t PcB = 48'h0000_2a51_3c40;
  localparam sq_vaddr_t PcC = 48'h0000_0b77_1f20;
  localparam sq_vaddr_t PcD = 48'h0000_4c09_62a0;
  localparam sq_vaddr_t PcE = 48'h0000_3d18_7a60;
  localparam sq_vaddr_t PcFill = 48'h0000_7700_0000;
  localparam sq_vaddr_t PcNew = 48'h0000_5e00_0000;
  localparam int unsigned OffA = 6;
  localparam int unsigned OffB = 5;
  localparam int unsigned OffC = 3;
  localparam int unsigned OffD = 4;
  localparam int unsigned OffE = 2;
  localparam int unsigned OffE2 = 7;

  function automatic sq_br_slot_t [1:0] two_branches(int unsigned first, int unsigned second);
    sq_br_slot_t [1:0] slots;
    slots = one_branch(first);
    slots[1].valid = 1'b1;
    slots[1].offset = sq_hw_t'(second);
    slots[1].kind = SqCfiBranch;
    return slots;
  endfunction

  function automatic hand_block_t make_hand(sq_ftq_ptr_t ptr, sq_vaddr_t pc,
                                            sq_br_slot_t [1:0] slots,
                                            sq_br_slot_t [1:0] branches, bit taken,
                                            int unsigned end_offset);
    hand_block_t block;
    block.ptr = ptr;
    block.pc = pc;
    block.slots = slots;
    block.pd = '0;
    for (int j = 0; j < 2; j++) begin
      block.pd.cfi[j].valid = branches[j].valid;
      block.pd.cfi[j].offset = branches[j].offset;
      block.pd.cfi[j].kind = branches[j].kind;
    end
    block.taken = taken;
    block.end_offset = end_offset;
    block.empty = 1'b0;
    block.meta = '0;
    return block;
  endfunction

  // One cycle with the given block in S1 (when present) and the piped block in S2. An armed
  // retirement goes in the same cycle.
  task automatic pipe_cycle(bit s1_present, hand_block_t next);
    bit s2_present;
    s2_present = pipe_full;
    if (s1_present) begin
      in.lookup_valid = 1'b1;
      in.lookup_pc = next.pc;
      in.stage = 1'b1;
    end
    if (s2_present) begin
      in.s2_valid = 1'b1;
      in.advance_valid = 1'b1;
      in.s2_ptr = pipe_block.ptr;
      in.s2_pred = pred_of(pipe_block.slots, pipe_block.taken, pipe_block.end_offset);
    end
    s2_phase();
    finish_cycle();
    if (s2_present) begin
      pipe_block.meta = seen_meta;
      hand_q.push_back(pipe_block);
      last_ptr = pipe_block.ptr;
    end
    pipe_full = s1_present;
    if (s1_present) pipe_block = next;
  endtask

  // A block through S1 and S2 on its own. An armed retirement goes in its S2 cycle, beside the
  // advance. The cycle process runs both cycles from the block's fields below, and takes the
  // block's pointer and its single branch's slots when asked to.
  sq_ftq_ptr_t hand_ptr;
  bit hand_new_ptr;
  sq_vaddr_t hand_pc;
  bit hand_single;
  int unsigned hand_offset;
  sq_br_slot_t [1:0] hand_slots;
  sq_br_slot_t [1:0] hand_branches;
  bit hand_taken;
  int unsigned hand_end;

  task automatic hand_block_full(sq_ftq_ptr_t ptr, sq_vaddr_t pc, sq_br_slot_t [1:0] slots,
                                 sq_br_slot_t [1:0] branches, bit taken, int unsigned end_offset);
    hand_ptr = ptr;
    hand_new_ptr = 1'b0;
    hand_pc = pc;
    hand_single = 1'b0;
    hand_slots = slots;
    hand_branches = branches;
    hand_taken = taken;
    hand_end = end_offset;
    run_cycles(CycleHandBlock, 2);
  endtask

  task automatic hand_block_cycles();
    loop_in_t armed;
    hand_block_t next;
    hand_block_t none;
    if (hand_new_ptr) hand_ptr = take_ptr();
    if (hand_single) begin
      hand_slots = one_branch(hand_offset);
      hand_branches = hand_slots;
      hand_end = hand_taken ? hand_offset : LastHw;
    end
    armed = in;
    next = make_hand(hand_ptr, hand_pc, hand_slots, hand_branches, hand_taken, hand_end);
    none = '{default: 0};
    in.retire_valid = 1'b0;
    in.update = '0;
    for (int step = 1; step < 3; step++) begin
      if (step == 2) begin
        in.retire_valid = armed.retire_valid;
        in.retire_ptr = armed.retire_ptr;
        in.update = armed.update;
      end
      pipe_cycle(step == 1, (step == 1) ? next : none);
    end
  endtask

  task automatic hand_block_at(sq_ftq_ptr_t ptr, sq_vaddr_t pc, int unsigned offset, bit taken);
    hand_ptr = ptr;
    hand_new_ptr = 1'b0;
    hand_pc = pc;
    hand_single = 1'b1;
    hand_offset = offset;
    hand_taken = taken;
    run_cycles(CycleHandBlock, 2);
  endtask

  // A block of one branch with the next pointer
  task automatic hand_block(sq_vaddr_t pc, int unsigned offset, bit taken);
    hand_new_ptr = 1'b1;
    hand_pc = pc;
    hand_single = 1'b1;
    hand_offset = offset;
    hand_taken = taken;
    run_cycles(CycleHandBlock, 2);
  endtask

  // A block whose BTB entry misses the branch, which falls through
  task automatic hand_block_miss(sq_vaddr_t pc, int unsigned offset);
    hand_block_full(take_ptr(), pc, '0, one_branch(offset), 1'b0, LastHw);
  endtask

  // Commit update of a queued block. TAGE gave each slot the branch's outcome, flipped where
  // tage_wrong says so.
  function automatic sq_pred_update_t make_update(hand_block_t block, bit [1:0] tage_wrong);
    sq_pred_update_t u;
    u = '0;
    u.valid = !block.empty;
    u.pc = block.pc;
    u.pd = block.pd;
    u.taken = block.taken;
    u.end_offset = sq_hw_t'(block.end_offset);
    for (int j = 0; j < 2; j++)
      u.br_taken[j] = block.taken && block.pd.cfi[j].valid &&
          block.pd.cfi[j].offset == sq_hw_t'(block.end_offset);
    u.pred_slots = block.slots;
    for (int s = 0; s < 2; s++)
      u.meta.tage[s].taken = (block.taken && block.slots[s].offset == sq_hw_t'(block.end_offset)) ^
          tage_wrong[s];
    u.meta.loop = block.meta;
    u.meta.loop.other_dir = u.meta.tage[block.meta.slot].taken;
    return u;
  endfunction

  // Retirement of the oldest queued block in the next cycle; TAGE right unless asked otherwise.
  // The cycle process takes the block off the queue when the cycle starts.
  bit arm_pending;
  bit [1:0] arm_tage_wrong;

  function automatic void arm_retire(bit [1:0] tage_wrong = 2'b00);
    arm_pending = 1'b1;
    arm_tage_wrong = tage_wrong;
  endfunction

  function automatic void take_armed();
    hand_block_t block;
    if (!arm_pending) return;
    arm_pending = 1'b0;
    block = hand_q.pop_front();
    in.retire_valid = 1'b1;
    in.retire_ptr = block.ptr;
    in.update = make_update(block, arm_tage_wrong);
  endfunction

  task automatic retire_blocks(int unsigned count);
    repeat (count) begin
      arm_retire();
      cycle();
    end
  endtask

  task automatic drain();
    while (hand_q.size() > 0) begin
      arm_retire();
      cycle();
    end
  endtask

  task automatic retire_through(sq_ftq_ptr_t ptr);
    bit done;
    done = 1'b0;
    while (!done && hand_q.size() > 0) begin
      done = hand_q[0].ptr == ptr;
      arm_retire();
      cycle();
    end
  endtask

  // Redirect naming ptr, then its restore in the next cycle. The named block keeps the corrected
  // outcome for its retirement.
  task automatic hand_redirect(sq_ftq_ptr_t ptr, int unsigned end_offset, bit taken, bit empty);
    int index;
    for (int step = 0; step < 2; step++) begin
      if (step == 1) begin
        index = -1;
        foreach (hand_q[i]) if (hand_q[i].ptr == ptr) index = i;
        if (index < 0) $fatal(1, "tb: redirect names a block that is not in flight");
        while (hand_q.size() > index + 1) void'(hand_q.pop_back());
        alloc_ptr = ptr_next(ptr);
        in.restore_valid = 1'b1;
        in.restore_ptr = ptr;
        in.restore_meta = hand_q[index].meta;
        in.restore_meta.other_dir = 1'b0;
        in.restore_pc = hand_q[index].pc;
        in.restore_end = sq_hw_t'(end_offset);
        in.restore_taken = taken;
        in.restore_empty = empty;
        if (empty) begin
          hand_q[index].empty = 1'b1;
        end else begin
          hand_q[index].taken = taken;
          hand_q[index].end_offset = end_offset;
        end
      end
      cycle();
    end
  endtask

  // Own entry of a slot, and the record of an entry, in the last block's metadata
  function automatic void expect_hit(string what, int unsigned slot, int entry);
    checks++;
    if ((entry < 0) ? seen_meta.hit[slot] !== 1'b0 :
        (seen_meta.hit[slot] !== 1'b1 || seen_meta.entry[slot] !== LoopEntryBits'(entry)))
      fail($sformatf("%s: meta (%s), expected slot %0d entry %0d", what, meta_text(seen_meta),
                     slot, entry));
  endfunction

  // Checkpoint record of an entry in the last block's metadata, exit_seen only out of sync
  function automatic void expect_record(string what, int unsigned entry, int unsigned spec,
                                        bit in_sync, bit exit_seen = 1'b0);
    int found;
    checks++;
    found = -1;
    for (int i = 1; i >= 0; i--)
      if (seen_meta.cp[i].valid === 1'b1 && seen_meta.cp[i].entry === LoopEntryBits'(entry)) found = i;
    if (found < 0 || seen_meta.cp[found].spec !== LoopCountBits'(spec) ||
        seen_meta.cp[found].in_sync !== in_sync ||
        (!in_sync && seen_meta.cp[found].exit_seen !== exit_seen))
      fail($sformatf(
           "%s: meta (%s), expected a record of entry %0d spec %0d in_sync %b exit_seen %b",
           what,
           meta_text(seen_meta),
           entry,
           spec,
           in_sync,
           exit_seen
           ));
  endfunction

  // A block of a one-entry packet: its own entry in slot 0 with that record
  function automatic void expect_cp(string what, int unsigned entry, bit hit, int unsigned spec,
                                    bit in_sync, bit exit_seen = 1'b0);
    if (hit) expect_hit(what, 0, entry);
    expect_record(what, entry, spec, in_sync, exit_seen);
  endfunction

  function automatic void expect_meta(string what, bit hit, int unsigned spec, bit in_sync);
    checks++;
    if (seen_meta.hit[0] !== hit)
      fail($sformatf("%s: meta (%s), expected hit %b", what, meta_text(seen_meta), hit));
    if (hit) expect_record(what, seen_meta.entry[0], spec, in_sync);
  endfunction

  // Entry for a branch, allocated in sync: its exit retires while it is the youngest block
  task automatic allocate_in_sync(sq_vaddr_t pc, int unsigned offset);
    hand_block(pc, offset, 1'b0);
    arm_retire(2'b01);
    cycle();
  endtask

  // A confident entry of trip 1, in sync, with nothing in flight
  task automatic make_confident(sq_vaddr_t pc, int unsigned offset);
    allocate_in_sync(pc, offset);
    repeat (4) begin
      hand_block(pc, offset, 1'b1);
      hand_block(pc, offset, 1'b0);
      drain();
    end
    hand_block(pc, offset, 1'b1);
    expect_true(seen_meta.hit[0] && seen_meta.confident && seen_meta.avail,
                "confident after four equal trips");
    hand_block(pc, offset, 1'b0);
    drain();
  endtask

  // Spec of an entry's record in a block's metadata, -1 when it has none
  function automatic int record_spec(sq_loop_meta_t meta, int unsigned entry);
    for (int i = 0; i < 2; i++)
      if (meta.cp[i].valid && meta.cp[i].entry == LoopEntryBits'(entry)) return meta.cp[i].spec;
    return -1;
  endfunction

  // A block of X (PcE, an entry that is not confident), two blocks of the confident C, then one
  // of the branch at pc, then a redirect of the second C block to its exit. C and X fill that
  // block's records, and the branch's last advance is squashed, so it leaves sync with the C
  // block as its marker.
  task automatic squash_after_c(sq_vaddr_t pc, int unsigned offset, output sq_ftq_ptr_t marker);
    hand_block(PcE, OffE, 1'b1);
    hand_block(PcC, OffC, 1'b1);
    hand_block(PcC, OffC, 1'b1);
    marker = last_ptr;
    expect_true(seen_meta.hit[0] && seen_meta.confident && seen_meta.avail,
                "confident C leads its block");
    hand_block(pc, offset, 1'b1);
    hand_redirect(marker, LastHw, 1'b0, 1'b0);
    expect_true(seen_desync == 1, "one entry leaves sync at the redirect of a C block");
  endtask

  // The entries that squash_after_c needs: C confident in entry 1, X in entry 2
  task automatic setup_c_and_x();
    make_confident(PcC, OffC);
    allocate_in_sync(PcE, OffE);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Restore from an in-sync record with each corrected outcome

  task automatic test_restore();
    sq_loop_meta_t meta;
    int unsigned expected_spec;
    sq_ftq_ptr_t named;
    test_name = "restore";
    do_reset();
    allocate_in_sync(PcA, OffA);
    make_confident(PcC, OffC);

    // A's second block keeps A and C in its records
    for (int variant = 0; variant < 4; variant++) begin
      hand_block(PcA, OffA, 1'b1);
      hand_block(PcA, OffA, 1'b1);
      named = last_ptr;
      meta = seen_meta;
      expect_cp("A recorded in sync", 0, 1'b1, record_spec(meta, 0), 1'b1);
      expect_true(record_spec(meta, 1) >= 0, "C recorded beside A");
      hand_block(PcA, OffA, 1'b1);
      unique case (variant)
        0: begin
          hand_redirect(named, OffA, 1'b1, 1'b0);
          expected_spec = record_spec(meta, 0) + 1;
        end
        1: begin
          hand_redirect(named, LastHw, 1'b0, 1'b0);
          expected_spec = 0;
        end
        2: begin
          hand_redirect(named, OffA - 2, 1'b1, 1'b0);
          expected_spec = record_spec(meta, 0);
        end
        default: begin
          hand_redirect(named, 0, 1'b0, 1'b1);
          expected_spec = record_spec(meta, 0);
        end
      endcase
      expect_true(seen_desync == 0, "restore of the recorded entries counts no desync");
      hand_block(PcA, OffA, 1'b1);
      expect_cp($sformatf("after restore variant %0d", variant), 0, 1'b1, expected_spec, 1'b1);
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Marker rule: out of sync at a squash, resync at the marker's retirement

  task automatic test_marker();
    sq_ftq_ptr_t named;
    test_name = "marker";
    do_reset();
    allocate_in_sync(PcB, OffB);
    setup_c_and_x();

    // Count since the marker added to the committed count: two passes before it, two after
    hand_block(PcB, OffB, 1'b1);
    hand_block(PcB, OffB, 1'b1);
    expect_cp("B in sync", 0, 1'b1, 1, 1'b1);
    squash_after_c(PcB, OffB, named);
    hand_block(PcB, OffB, 1'b1);
    expect_cp("first block after the marker", 0, 1'b1, 0, 1'b0);
    hand_block(PcB, OffB, 1'b1);
    expect_cp("second block after the marker", 0, 1'b1, 1, 1'b0);
    retire_through(named);
    hand_block(PcB, OffB, 1'b1);
    expect_cp("resync at the marker", 0, 1'b1, 2 + 2, 1'b1);

    // Count alone after an exit since the marker
    squash_after_c(PcB, OffB, named);
    hand_block(PcB, OffB, 1'b0);
    hand_block(PcB, OffB, 1'b1);
    expect_cp("after an exit since the marker", 0, 1'b1, 0, 1'b0, 1'b1);
    retire_through(named);
    hand_block(PcB, OffB, 1'b1);
    expect_cp("resync after an exit", 0, 1'b1, 1, 1'b1);

    // Resync in the S2 cycle of a block of the same entry. B's exit and its two continuing
    // blocks after it retire before the marker.
    squash_after_c(PcB, OffB, named);
    hand_block(PcB, OffB, 1'b1);
    while (hand_q[0].ptr != named) begin
      arm_retire();
      cycle();
    end
    arm_retire();
    hand_block(PcB, OffB, 1'b1);
    expect_cp("record in the resync cycle is the entry as it was", 0, 1'b1, 1, 1'b0);
    hand_block(PcB, OffB, 1'b1);
    expect_cp("resync then advance", 0, 1'b1, 2 + 1 + 1, 1'b1);
    drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Allocation while blocks of the branch are in flight

  task automatic test_allocation_in_flight();
    sq_ftq_ptr_t s1_ptr;
    sq_ftq_ptr_t s0_ptr;
    test_name = "allocation in flight";
    do_reset();
    hand_block(PcD, OffD, 1'b0);
    for (int i = 0; i < 4; i++) hand_block(PcD, OffD, 1'b1);

    // d5 is in S2 and d6 already allocated, the youngest block, while d0 allocates the entry
    s1_ptr = take_ptr();
    s0_ptr = take_ptr();
    arm_retire(2'b01);
    hand_block_at(s1_ptr, PcD, OffD, 1'b1);
    expect_meta("block in S2 at the allocation", 1'b0, 0, 1'b0);
    hand_block_at(s0_ptr, PcD, OffD, 1'b1);
    expect_cp("marker block", 0, 1'b1, 0, 1'b0);
    hand_block(PcD, OffD, 1'b1);
    expect_cp("block after the marker", 0, 1'b1, 0, 1'b0);
    hand_block(PcD, OffD, 1'b1);
    expect_cp("second block after the marker", 0, 1'b1, 1, 1'b0);
    retire_through(s0_ptr);
    hand_block(PcD, OffD, 1'b1);
    expect_cp("resync at the marker", 0, 1'b1, 6 + 2, 1'b1);
    drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Aging, replacement, freeing and saturation

  task automatic test_aging();
    sq_vaddr_t fill_pc[MaxLoopEntries];
    sq_vaddr_t new_pc;
    test_name = "aging";
    do_reset();
    for (int i = 0; i < Entries; i++) begin
      fill_pc[i] = PcFill + sq_vaddr_t'(i * 32);
      allocate_in_sync(fill_pc[i], OffE);
    end
    hand_block(fill_pc[Entries-1], OffE, 1'b1);
    expect_cp("last filled branch in the last entry", Entries - 1, 1'b1, 0, 1'b1);
    drain();

    // No entry at age 0: seven allocations only age the table
    for (int k = 0; k < 7; k++) begin
      new_pc = PcNew + sq_vaddr_t'(k * 32);
      hand_block(new_pc, OffE, 1'b0);
      arm_retire(2'b01);
      cycle();
      hand_block(new_pc, OffE, 1'b1);
      expect_meta($sformatf("aging step %0d allocates nothing", k), 1'b0, 0, 1'b0);
      drain();
    end

    // The eighth takes entry 0, and wins over an advance of the old branch of entry 0 in the
    // same cycle, whose block becomes the new entry's marker
    new_pc = PcNew + sq_vaddr_t'(7 * 32);
    hand_block(new_pc, OffE, 1'b0);
    arm_retire(2'b01);
    hand_block(fill_pc[0], OffE, 1'b1);
    expect_hit("old branch of entry 0 bound from its S1 lookup", 0, 0);
    hand_block(new_pc, OffE, 1'b1);
    hand_block(new_pc, OffE, 1'b1);
    expect_cp("new branch in entry 0, one advance after the marker", 0, 1'b1, 1, 1'b0);
    hand_block(fill_pc[0], OffE, 1'b1);
    expect_meta("old branch of entry 0 replaced", 1'b0, 0, 1'b0);

    // A trained entry is not a victim: entry 1 is trained and freed, the new branch takes entry 2
    drain();
    hand_block_full(take_ptr(), fill_pc[1], two_branches(OffE, OffE2), two_branches(OffE, OffE2),
                    1'b0, LastHw);
    arm_retire(2'b11);
    cycle();
    hand_block(fill_pc[1], OffE, 1'b1);
    expect_meta("entry freed at an exit with a zero count", 1'b0, 0, 1'b0);
    hand_block(fill_pc[1], OffE2, 1'b1);
    expect_cp("second branch of the block in entry 2, in sync", 2, 1'b1, 0, 1'b1);

    // Entry 3 counts to the limit: spec saturates, and the 1024th continuing commit frees it.
    // Block i retires in the cycle of block i + 1's lookup.
    drain();
    for (int i = 0; i <= CountMax + 2; i++) begin
      if (hand_q.size() > 0) arm_retire();
      hand_block(fill_pc[3], OffE, 1'b1);
      if (i > CountMax + 1) expect_meta("freed at count overflow", 1'b0, 0, 1'b0);
      else if (i > 0)
        expect_cp($sformatf("count %0d", i), 3, 1'b1, (i > CountMax) ? CountMax : i, 1'b1);
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Perf events follow the prediction's slot, also when its entry was freed or reused since

  task automatic test_perf_attribution();
    sq_loop_meta_t meta;
    test_name = "perf attribution";
    do_reset();

    // Branch X at OffE2 learns a trip of 2 in entry 0
    allocate_in_sync(PcA, OffE2);
    for (int pass = 0; pass < 4; pass++) begin
      hand_block(PcA, OffE2, 1'b1);
      hand_block(PcA, OffE2, 1'b1);
      hand_block(PcA, OffE2, 1'b0);
      drain();
    end

    // A pass held back by the usefulness counter, whose exit TAGE missed: the counter goes to 0
    hand_block(PcA, OffE2, 1'b1);
    expect_true(seen_meta.avail && !seen_meta.used, "held back at reset");
    hand_block(PcA, OffE2, 1'b1);
    hand_block(PcA, OffE2, 1'b0);
    retire_blocks(2);
    arm_retire(2'b01);
    cycle();

    // Two passes, the second with no continuing outcome, then one block of X used and right
    hand_block(PcA, OffE2, 1'b1);
    hand_block(PcA, OffE2, 1'b1);
    hand_block(PcA, OffE2, 1'b0);
    expect_true(seen_meta.used && seen_meta.dir == 1'b0, "exit predicted");
    hand_block(PcA, OffE2, 1'b0);
    hand_block(PcA, OffE2, 1'b1);
    expect_true(seen_meta.used && seen_meta.dir == 1'b1, "continue predicted before the free");

    // Branch Y at OffE of the same packet, taken, which TAGE missed
    hand_block(PcA, OffE, 1'b1);

    // One block with both branches: Y not taken, X taken, X predicted from slot 1
    hand_block_full(take_ptr(), PcA, two_branches(OffE, OffE2), two_branches(OffE, OffE2), 1'b1,
                    OffE2);
    meta = seen_meta;
    expect_true(meta.hit == 2'b10 && meta.slot == 1'b1 && meta.entry[1] == 0 && meta.used &&
                meta.dir, "X predicted from slot 1");

    // X's two exits retire, the second with a zero count, and free entry 0
    retire_blocks(4);
    hand_block(PcA, OffE2, 1'b1);
    expect_meta("X freed", 1'b0, 0, 1'b0);

    // The continuing block of X was used and right
    retire_blocks(1);
    expect_true(perf_right_seen == 2'b01 && perf_wrong_seen == 2'b00,
                $sformatf("used and right after the free: right %b wrong %b", perf_right_seen,
                          perf_wrong_seen));

    // Y allocates entry 0
    arm_retire(2'b01);
    cycle();
    hand_block(PcA, OffE, 1'b1);
    expect_hit("Y in entry 0", 0, 0);

    // The block of both branches: the prediction was for X, which is CFI 1
    retire_blocks(1);
    expect_true(perf_right_seen == 2'b10 && perf_wrong_seen == 2'b00,
                $sformatf("used and right on CFI 1 after entry 0 was reused: right %b wrong %b",
                          perf_right_seen, perf_wrong_seen));
    drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Out of sync across the FTQ wrap, lap after lap

  task automatic test_wrap();
    sq_ftq_ptr_t named;
    int unsigned committed;
    int unsigned count;
    int unsigned crossings;
    test_name = "wrap";
    do_reset();
    allocate_in_sync(PcB, OffB);
    setup_c_and_x();
    committed = 0;
    crossings = 0;
    for (int round = 0; round < 20 * FtqEntries / 5; round++) begin
      squash_after_c(PcB, OffB, named);
      count = 1 + round % 4;
      for (int i = 0; i < count; i++) begin
        hand_block(PcB, OffB, 1'b1);
        if (last_ptr.phase != named.phase) crossings++;
        expect_cp("out of sync", 0, 1'b1, i, 1'b0);
      end

      // B never exits, so every B block before the marker counts
      while (hand_q[0].ptr != named) begin
        if (hand_q[0].pc == PcB) committed++;
        arm_retire();
        cycle();
      end
      arm_retire();
      cycle();
      hand_block(PcB, OffB, 1'b1);
      expect_cp($sformatf("resync in round %0d", round), 0, 1'b1, committed + count, 1'b1);
    end
    expect_true(crossings >= 4, $sformatf("only %0d advances across the wrap", crossings));
    drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Body branch that mispredicts every third pass of the inner loop L (PcA), inside the outer
  // loop O (PcC). Each redirect names the body block, which holds no entry, after the blocks of
  // L and, at L's exit, of O have advanced on the squashed path. The body block's records keep
  // both, so neither leaves sync, and both exits stay predicted.

  localparam int unsigned TripInner = 3;
  localparam int unsigned TripOuter = 2;

  // Retirement of the oldest block; TAGE misses the exits of L and O
  function automatic void arm_retire_exits_missed();
    bit exit_block;
    exit_block = (hand_q[0].pc == PcA || hand_q[0].pc == PcC) && !hand_q[0].taken &&
        !hand_q[0].empty;
    arm_retire({1'b0, exit_block});
  endfunction

  task automatic retire_down_to(int unsigned in_flight);
    while (hand_q.size() > in_flight) begin
      arm_retire_exits_missed();
      cycle();
    end
  endtask

  task automatic outer_run(bit mispredict, bit check, inout int unsigned passes,
                           inout int unsigned exits, inout int unsigned exits_used,
                           inout int unsigned redirects_seen);
    sq_ftq_ptr_t body;
    for (int o = 0; o <= TripOuter; o++) begin
      for (int i = 0; i <= TripInner; i++) begin
        hand_block(PcD, OffD, 1'b0);
        body = last_ptr;
        passes++;
        if (mispredict && passes % 3 == 0) begin
          hand_block(PcA, OffA, i < TripInner);
          if (i == TripInner) hand_block(PcC, OffC, o < TripOuter);
          hand_redirect(body, OffD, 1'b1, 1'b0);
          redirects_seen++;
          if (check) expect_true(seen_desync == 0, "no entry leaves sync at a body redirect");
        end
        hand_block(PcA, OffA, i < TripInner);
        if (check) begin
          expect_true(seen_use == 2'b01 && seen_dir[0] == (i < TripInner),
                      $sformatf("L predicted on pass %0d of %0d: use %b dir %b", i, TripInner,
                                seen_use, seen_dir));
          if (i == TripInner) begin
            exits++;
            if (seen_use[0] && !seen_dir[0]) exits_used++;
          end
        end
        retire_down_to(6);
      end
      hand_block(PcC, OffC, o < TripOuter);
      if (check) begin
        expect_true(seen_use == 2'b01 && seen_dir[0] == (o < TripOuter),
                    $sformatf("O predicted on pass %0d of %0d: use %b dir %b", o, TripOuter,
                              seen_use, seen_dir));
        if (o == TripOuter) begin
          exits++;
          if (seen_use[0] && !seen_dir[0]) exits_used++;
        end
      end
    end
  endtask

  task automatic test_body_mispredicts();
    int unsigned passes;
    int unsigned exits;
    int unsigned exits_used;
    int unsigned redirects_seen;
    int unsigned desync_before;
    int unsigned lost_before;
    test_name = "body mispredicts";
    do_reset();
    allocate_in_sync(PcA, OffA);
    allocate_in_sync(PcC, OffC);
    passes = 0;
    exits = 0;
    exits_used = 0;
    redirects_seen = 0;
    repeat (6) begin
      outer_run(1'b0, 1'b0, passes, exits, exits_used, redirects_seen);
      retire_down_to(0);
    end
    desync_before = dut_desync;
    lost_before = dut_lost;
    passes = 0;
    repeat (8) outer_run(1'b1, 1'b1, passes, exits, exits_used, redirects_seen);
    retire_down_to(0);
    expect_true(redirects_seen >= 30, $sformatf("only %0d body redirects", redirects_seen));
    expect_true(dut_desync == desync_before, $sformatf("%0d entries left sync",
                                                       dut_desync - desync_before));
    expect_true(dut_lost == lost_before, $sformatf("%0d loop predictions lost",
                                                   dut_lost - lost_before));
    expect_true(exits > 0 && exits_used == exits, $sformatf("%0d of %0d exits predicted",
                                                            exits_used, exits));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Redirect naming a block in which an out-of-sync entry took an early exit: the record saved
  // out of sync sends the entry out of sync at that block, with its count and exit_seen cleared

  task automatic test_early_exit_restore();
    sq_ftq_ptr_t marker;
    sq_ftq_ptr_t named;
    test_name = "restore of an early exit";
    do_reset();
    allocate_in_sync(PcB, OffB);
    setup_c_and_x();
    for (int i = 0; i < 3; i++) hand_block(PcB, OffB, 1'b1);
    squash_after_c(PcB, OffB, marker);
    for (int i = 0; i < 5; i++) hand_block(PcB, OffB, 1'b1);
    hand_block(PcB, OffB, 1'b0);
    named = last_ptr;
    expect_cp("early exit block records B out of sync", 0, 1'b1, 5, 1'b0, 1'b0);
    hand_block(PcB, OffB, 1'b1);
    expect_cp("exit seen after the early exit", 0, 1'b1, 0, 1'b0, 1'b1);
    hand_redirect(named, OffB, 1'b1, 1'b0);
    expect_true(seen_desync == 0, "an entry already out of sync counts no desync");
    hand_block(PcB, OffB, 1'b1);
    expect_cp("out of sync at the named block, count and exit_seen cleared", 0, 1'b1, 0, 1'b0,
              1'b0);
    hand_block(PcB, OffB, 1'b1);
    retire_through(named);
    hand_block(PcB, OffB, 1'b1);
    expect_cp("resync counts every pass", 0, 1'b1, 3 + 5 + 1 + 2, 1'b1);
    drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Redirect naming a block younger than a marker that has committed since: the entry resynced
  // at the marker and trained nothing after it, so the record saved out of sync goes back from
  // the committed count

  task automatic test_committed_marker_restore();
    sq_ftq_ptr_t marker;
    sq_ftq_ptr_t named;
    test_name = "restore after the marker committed";
    do_reset();
    allocate_in_sync(PcB, OffB);
    setup_c_and_x();
    hand_block(PcB, OffB, 1'b1);
    hand_block(PcB, OffB, 1'b1);
    squash_after_c(PcB, OffB, marker);
    hand_block(PcB, OffB, 1'b1);
    hand_block(PcB, OffB, 1'b1);
    named = last_ptr;
    expect_cp("named block records B out of sync", 0, 1'b1, 1, 1'b0);
    hand_block(PcB, OffB, 1'b1);
    hand_block(PcB, OffB, 1'b1);
    retire_through(marker);
    hand_redirect(named, OffB, 1'b1, 1'b0);
    expect_true(seen_desync == 0, "B, resynced and clean, stays in sync");
    hand_block(PcB, OffB, 1'b1);
    expect_cp("committed plus the saved count plus the named block's step", 0, 1'b1, 2 + 1 + 1,
              1'b1);
    hand_block(PcB, OffB, 1'b1);
    retire_through(named);
    hand_block(PcB, OffB, 1'b1);
    expect_cp("each pass counted once", 0, 1'b1, 2 + 2 + 2, 1'b1);
    drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // The confident A goes out of sync at a redirect of a D block, and a later A block records it
  // out of sync. After the D marker retires, a redirect of that A block puts A back in sync from
  // its committed count while no A block has committed since the resync, and sends it out of
  // sync at the named block once one has.

  task automatic test_clean_restore();
    sq_ftq_ptr_t marker;
    sq_ftq_ptr_t named;
    for (int trained = 0; trained < 2; trained++) begin
      test_name = trained ? "restore after a training since the resync" :
          "restore of a clean resynced entry";
      do_reset();
      make_confident(PcA, OffA);
      make_confident(PcC, OffC);
      make_confident(PcD, OffD);

      // One pass of A commits ahead of the marker, and a second would be a wrong prediction of
      // its trip, which clears conf. The C block pushes A out of recent.
      hand_block(PcA, OffA, 1'b1);
      hand_block(PcC, OffC, 1'b1);
      hand_block(PcD, OffD, 1'b1);
      marker = last_ptr;
      expect_true(record_spec(seen_meta, 0) < 0, "D block records D and C, not A");
      hand_block(PcA, OffA, 1'b1);
      hand_redirect(marker, OffD, 1'b1, 1'b0);
      expect_true(seen_desync == 1, "A leaves sync at the D block");

      hand_block(PcA, OffA, 1'b1);
      hand_block(PcA, OffA, 1'b1);
      named = last_ptr;
      expect_cp("named block records A out of sync", 0, 1'b1, 1, 1'b0);
      expect_true(seen_meta.confident && !seen_meta.avail, "A confident and not predicting");
      hand_block(PcA, OffA, 1'b1);
      retire_through(marker);
      if (trained) retire_blocks(1);
      hand_redirect(named, OffA, 1'b1, 1'b0);
      expect_true(seen_desync == trained, $sformatf("%0d entries leave sync at the A block",
                                                    seen_desync));

      // recent holds A first when A is back in sync, and loses it otherwise
      hand_block(PcB, OffB, 1'b1);
      expect_hit("B has no entry", 0, -1);
      if (trained) begin
        expect_true(record_spec(seen_meta, 0) < 0,
                    $sformatf("recent lost A: meta (%s)", meta_text(seen_meta)));
      end else begin
        expect_true(seen_meta.cp[0].valid && seen_meta.cp[0].entry == 0,
                    $sformatf("recent holds A first: meta (%s)", meta_text(seen_meta)));
        expect_record("A back in sync from its committed count", 0, 1 + 1 + 1, 1'b1);
      end
      hand_block(PcA, OffA, 1'b1);
      if (trained) expect_cp("A advanced out of sync", 0, 1'b1, 0, 1'b0);
      else expect_cp("A advanced in sync", 0, 1'b1, 1 + 1 + 1, 1'b1);
      expect_true(seen_meta.avail == !trained, "A predicts only in sync");
      drain();
      hand_block(PcA, OffA, 1'b1);
      expect_cp("each pass counted once", 0, 1'b1, 1 + 2 + 1, 1'b1);
      drain();
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // A block that ends the inner loop I at slot 0 and continues the outer loop O at slot 1, both
  // in packet PcA: both entries are advanced and recorded, and a redirect restores both

  // Retirement of the oldest block; TAGE misses every exit of I and O
  function automatic void arm_retire_nest();
    bit [1:0] wrong;
    hand_block_t block;
    block = hand_q[0];
    wrong = '0;
    for (int s = 0; s < 2; s++)
      wrong[s] = block.slots[s].valid && block.slots[s].offset <= block.end_offset &&
          !(block.taken && block.slots[s].offset == block.end_offset);
    arm_retire(wrong);
  endfunction

  // One pass of the outer loop: I taken twice, then I's exit in a block that goes on to O
  task automatic nest_pass(bit outer_continues);
    for (int i = 0; i < 2; i++)
      hand_block_full(take_ptr(), PcA, two_branches(OffE, OffE2), two_branches(OffE, OffE2),
                      1'b1, OffE);
    hand_block_full(take_ptr(), PcA, two_branches(OffE, OffE2), two_branches(OffE, OffE2),
                    outer_continues, outer_continues ? OffE2 : LastHw);
  endtask

  task automatic test_inner_exit_outer_continue();
    sq_ftq_ptr_t named;
    test_name = "inner exit and outer continue in one block";
    do_reset();

    // O in entry 0 from a block that starts after I, then I in entry 1
    hand_block_full(take_ptr(), PcA + sq_vaddr_t'(2 * (OffE + 1)), one_branch(OffE2),
                    one_branch(OffE2), 1'b0, LastHw);
    arm_retire(2'b01);
    cycle();
    hand_block_full(take_ptr(), PcA, two_branches(OffE, OffE2), two_branches(OffE, OffE2), 1'b1,
                    OffE2);
    arm_retire(2'b01);
    cycle();

    // Trips of 2 for both, learned with TAGE missing every exit
    repeat (6) begin
      for (int o = 0; o <= 2; o++) nest_pass(o < 2);
        while (hand_q.size() > 0) begin
        arm_retire_nest();
        cycle();
      end
    end

    // I's exit is used at slot 0, and slot 1 yields to it; both entries advance
    for (int o = 0; o <= 2; o++) begin
      hand_block_full(take_ptr(), PcA, two_branches(OffE, OffE2), two_branches(OffE, OffE2),
                      1'b1, OffE);
      if (o > 0) begin
        expect_record("I advanced by its exit", 1, 0, 1'b1);
        expect_record("O advanced beside it", 0, o, 1'b1);
      end
      hand_block_full(take_ptr(), PcA, two_branches(OffE, OffE2), two_branches(OffE, OffE2),
                      1'b1, OffE);
      hand_block_full(take_ptr(), PcA, two_branches(OffE, OffE2), two_branches(OffE, OffE2),
                      o < 2, (o < 2) ? OffE2 : LastHw);
      expect_true(seen_meta.hit == 2'b11 && seen_meta.entry[0] == 1 && seen_meta.entry[1] == 0,
                  $sformatf("both slots bound: %s", meta_text(seen_meta)));
      expect_true(seen_use == 2'b01 && !seen_dir[0] && seen_meta.slot == 0 && seen_meta.used,
                  $sformatf("I's exit used at slot 0: use %b dir %b", seen_use, seen_dir));
      expect_record("I recorded in the exit block", 1, 2, 1'b1);
      expect_record("O recorded in the exit block", 0, o, 1'b1);
    end
    while (hand_q.size() > 0) begin
      arm_retire_nest();
      cycle();
    end

    // The exit block taken as the outer exit on the predicted path, then corrected to continue O
    hand_block_full(take_ptr(), PcA, two_branches(OffE, OffE2), two_branches(OffE, OffE2), 1'b1,
                    OffE);
    hand_block_full(take_ptr(), PcA, two_branches(OffE, OffE2), two_branches(OffE, OffE2), 1'b1,
                    OffE);
    hand_block_full(take_ptr(), PcA, two_branches(OffE, OffE2), two_branches(OffE, OffE2), 1'b0,
                    LastHw);
    named = last_ptr;
    expect_record("I before the named block", 1, 2, 1'b1);
    expect_record("O before the named block", 0, 0, 1'b1);
    hand_block_full(take_ptr(), PcA, two_branches(OffE, OffE2), two_branches(OffE, OffE2), 1'b1,
                    OffE);
    hand_redirect(named, OffE2, 1'b1, 1'b0);
    expect_true(seen_desync == 0, "restore of both own entries counts no desync");
    hand_block_full(take_ptr(), PcA, two_branches(OffE, OffE2), two_branches(OffE, OffE2), 1'b1,
                    OffE);
    expect_record("I restored and stepped by its exit", 1, 0, 1'b1);
    expect_record("O restored and stepped by its continue", 0, 1, 1'b1);
    while (hand_q.size() > 0) begin
      arm_retire_nest();
      cycle();
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Redirect at a loop branch whose block missed it in the BTB and so recorded no hit: the
  // corrected outcome reaches the entry by address

  task automatic test_no_hit_redirect();
    sq_ftq_ptr_t named;
    test_name = "redirect without a hit";
    do_reset();
    allocate_in_sync(PcB, OffB);
    for (int i = 0; i < 3; i++) hand_block(PcB, OffB, 1'b1);
    hand_block_miss(PcB, OffB);
    named = last_ptr;
    expect_true(seen_meta.hit == 2'b00, "no hit in the block that missed the branch");
    expect_record("B recorded from the recent entries", 0, 3, 1'b1);
    hand_block(PcB, OffB, 1'b1);
    hand_redirect(named, OffB, 1'b1, 1'b0);
    expect_true(seen_desync == 0, "restore counts no desync");
    hand_block(PcB, OffB, 1'b1);
    expect_cp("corrected outcome reached B by address", 0, 1'b1, 3 + 1, 1'b1);
    drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Usefulness counter: held back at -1, up when the loop beat TAGE, saturating at 7 and -8

  // Pass of a trip-2 loop, continuing taken; TAGE misses the exit when asked
  task automatic useful_pass(sq_vaddr_t pc, int unsigned offset, bit tage_misses_exit,
                             output bit used_seen, output bit avail_seen);
    used_seen = 1'b1;
    avail_seen = 1'b1;
    for (int i = 0; i < 3; i++) begin
      hand_block(pc, offset, i < 2);
      used_seen &= seen_meta.used;
      avail_seen &= seen_meta.avail;
    end
    retire_blocks(2);
    arm_retire({1'b0, tage_misses_exit});
    cycle();
  endtask

  // Retirement of the oldest block with the opposite outcome, which TAGE got right
  task automatic retire_flipped();
    hand_q[0].taken = !hand_q[0].taken;
    hand_q[0].end_offset = hand_q[0].taken ? int'(hand_q[0].slots[0].offset) : LastHw;
    arm_retire();
    cycle();
  endtask

  task automatic test_useful();
    bit used_seen;
    bit avail_seen;
    test_name = "usefulness";
    do_reset();
    allocate_in_sync(PcA, OffA);
    allocate_in_sync(PcB, OffB);
    for (int pass = 0; pass < 4; pass++) begin
      useful_pass(PcA, OffA, 1'b0, used_seen, avail_seen);
      useful_pass(PcB, OffB, 1'b0, used_seen, avail_seen);
    end

    // Confident and in sync, but held back; agreeing with TAGE moves nothing
    useful_pass(PcA, OffA, 1'b0, used_seen, avail_seen);
    expect_true(avail_seen && !used_seen, "held back at -1");
    useful_pass(PcA, OffA, 1'b1, used_seen, avail_seen);
    expect_true(avail_seen && !used_seen, "still held back after agreeing with TAGE");
    useful_pass(PcB, OffB, 1'b0, used_seen, avail_seen);
    expect_true(avail_seen && used_seen, "used at 0 after one exit that TAGE missed");

    // Eight more exits that TAGE missed: 7 saturated
    for (int pass = 0; pass < 8; pass++) useful_pass(PcA, OffA, 1'b1, used_seen, avail_seen);
    expect_true(used_seen, "used while counting up");

    // Eight used predictions in flight, each wrong against a right TAGE: 7 to -1, probed by B
    for (int i = 0; i < 8; i++) hand_block(PcA, OffA, (i % 3) != 2);
    expect_true(seen_meta.used, "eighth block in flight used");
    for (int i = 0; i < 7; i++) retire_flipped();
    hand_block(PcB, OffB, 1'b1);
    expect_true(seen_meta.avail && seen_meta.used, "used at 0 after seven wrong from 7");
    retire_flipped();
    hand_block(PcB, OffB, 1'b1);
    expect_true(seen_meta.avail && !seen_meta.used, "held back at -1 after eight wrong from 7");
    drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Program walker for loop traffic

  typedef struct {
    sq_vaddr_t base[3];
    int unsigned start[3];
    int unsigned blocks;
    int unsigned loop_offset;
    int noise_offset;
    bit dir;
    int unsigned trip;
  } loop_t;

  typedef struct {
    int unsigned loop;
    int unsigned block;
    int unsigned start;
    int unsigned iter;
    int unsigned trip;
    int unsigned seq;
  } walk_t;

  typedef struct {
    sq_ftq_ptr_t ptr;
    walk_t walk;
    bit correct;
    sq_vaddr_t pc;
    sq_br_slot_t [1:0] slots;
    sq_pd_summary_t pd;
    bit [1:0] tage;
    sq_loop_meta_t meta;
    sq_pred_t pred;
    bit true_taken;
    int unsigned true_end;
    bit pending;
    bit empty;
    int unsigned advanced_at;
    int unsigned redirect_at;
  } block_t;

  loop_t loops[$];
  block_t flight[$];
  walk_t next_walk;
  bit next_correct;
  bit s2_valid;
  block_t s2_block;
  int unsigned s1_wait;
  bit restore_pending;
  loop_in_t restore_saved;
  int unsigned salt;
  int unsigned active_loops;

  // Knobs, in percent unless named otherwise
  int unsigned knob_bubble;
  int unsigned knob_override;
  int unsigned knob_replay;
  int unsigned knob_btb_miss;
  int unsigned knob_tage_loop_wrong;
  int unsigned knob_tage_noise_wrong;
  int unsigned knob_noise_taken;
  int unsigned knob_commit;
  int unsigned knob_min_commit;
  int unsigned knob_redirect_delay;
  int unsigned knob_trip_change;
  int unsigned knob_enable_toggle;

  // Engine state that spans the design's step
  int engine_kind;
  int engine_target;
  int unsigned engine_partial;
  bit engine_retiring;
  bit engine_staging;
  block_t engine_s1_block;

  int unsigned mispredicts;
  int unsigned redirects;
  int unsigned overrides;
  int unsigned replays;

  function automatic int unsigned mix(int unsigned value);
    int unsigned x;
    x = value ^ salt;
    x = (x ^ (x >> 16)) * 32'h7feb_352d;
    x = (x ^ (x >> 15)) * 32'h846c_a68b;
    return x ^ (x >> 16);
  endfunction

  function automatic bit last_block(walk_t walk);
    return walk.block == loops[walk.loop].blocks - 1;
  endfunction

  function automatic bit has_noise(walk_t walk);
    return last_block(walk) && loops[walk.loop].noise_offset >= 0 &&
        loops[walk.loop].noise_offset >= int'(walk.start);
  endfunction

  function automatic walk_t loop_head(walk_t walk);
    walk_t next;
    next = walk;
    next.block = 0;
    next.start = loops[walk.loop].start[0];
    next.iter = walk.iter + 1;
    next.seq = walk.seq + 1;
    return next;
  endfunction

  function automatic walk_t next_loop(walk_t walk);
    walk_t next;
    int unsigned hash;
    hash = mix(walk.seq * 3 + 1);
    next.loop = hash % active_loops;
    next.block = 0;
    next.start = loops[next.loop].start[0];
    next.iter = 0;
    next.seq = walk.seq + 1;
    next.trip = loops[next.loop].trip;
    if ((hash >> 8) % 1000 < knob_trip_change) begin
      next.trip = (hash >> 20) % 40;
      if ((hash >> 18) % 4 == 0) next.trip = 0;
    end
    return next;
  endfunction

  function automatic walk_t successor(walk_t walk, bit taken, int unsigned end_offset);
    walk_t next;
    loop_t body;
    body = loops[walk.loop];
    if (!last_block(walk)) begin
      next = walk;
      next.block++;
      next.start = body.start[next.block];
      next.seq++;
      return next;
    end
    if (has_noise(walk) && taken && end_offset == body.noise_offset) begin
      next = walk;
      next.start = body.noise_offset + 1;
      next.seq++;
      return next;
    end
    if ((taken && end_offset == body.loop_offset) == body.dir) return loop_head(walk);
    return next_loop(walk);
  endfunction

  function automatic bit noise_taken(walk_t walk);
    return mix(walk.seq * 3 + 2) % 100 < knob_noise_taken;
  endfunction

  function automatic void truth(walk_t walk, output bit taken, output int unsigned end_offset);
    loop_t body;
    body = loops[walk.loop];
    taken = 1'b0;
    end_offset = LastHw;
    if (!last_block(walk)) return;
    if (has_noise(walk) && noise_taken(walk)) begin
      taken = 1'b1;
      end_offset = body.noise_offset;
      return;
    end
    if ((walk.iter < walk.trip) ? body.dir : !body.dir) begin
      taken = 1'b1;
      end_offset = body.loop_offset;
    end
  endfunction

  function automatic block_t make_block(walk_t walk, bit correct);
    block_t block;
    loop_t body;
    int count;
    body = loops[walk.loop];
    block = '{default: 0};
    block.walk = walk;
    block.correct = correct;
    block.pc = body.base[walk.block] + sq_vaddr_t'(2 * walk.start);
    block.pd = '0;
    count = 0;
    if (has_noise(walk)) begin
      block.pd.cfi[count].valid = 1'b1;
      block.pd.cfi[count].offset = sq_hw_t'(body.noise_offset);
      block.pd.cfi[count].kind = SqCfiBranch;
      count++;
    end
    if (last_block(walk) && body.loop_offset >= walk.start) begin
      block.pd.cfi[count].valid = 1'b1;
      block.pd.cfi[count].offset = sq_hw_t'(body.loop_offset);
      block.pd.cfi[count].kind = SqCfiBranch;
    end
    block.slots = '0;
    if ($urandom_range(99) >= knob_btb_miss)
      for (int s = 0; s < 2; s++) begin
        block.slots[s].valid = block.pd.cfi[s].valid;
        block.slots[s].offset = block.pd.cfi[s].offset;
        block.slots[s].kind = block.pd.cfi[s].kind;
      end
    // A BTB slot of another kind at the branch's offset binds nothing. Only wrong-path blocks get
    // one, because they never retire.
    if (!correct && block.slots[0].valid && $urandom_range(19) == 0) block.slots[0].kind = SqCfiJump;
    if (correct) truth(walk, block.true_taken, block.true_end);
    return block;
  endfunction

  // Final prediction from TAGE's guesses and the design's loop outputs
  function automatic void predict(inout block_t block);
    loop_t body;
    bit guess;
    bit noise_truth;
    logic [1:0] use_slot;
    logic [1:0] loop_dir;
    body = loops[block.walk.loop];
    select_s2(pred_of(block.slots, 1'b0, LastHw), use_slot, loop_dir);
    block.pred.taken = 1'b0;
    block.pred.end_offset = sq_hw_t'(LastHw);
    block.pred.slots = block.slots;
    block.tage = '0;
    for (int s = 1; s >= 0; s--) begin
      if (!block.slots[s].valid) continue;
      if (block.slots[s].kind != SqCfiBranch) begin
        guess = 1'b1;
      end else if (block.slots[s].offset == body.loop_offset && last_block(block.walk)) begin
        guess = ($urandom_range(99) < knob_tage_loop_wrong) ? !body.dir : body.dir;
      end else begin
        noise_truth = block.correct ? noise_taken(block.walk) : 1'($urandom);
        guess = ($urandom_range(99) < knob_tage_noise_wrong) ? !noise_truth : noise_truth;
      end
      block.tage[s] = guess;
      if (use_slot[s]) guess = loop_dir[s];
      if (guess) begin
        block.pred.taken = 1'b1;
        block.pred.end_offset = block.slots[s].offset;
      end
    end
  endfunction

  function automatic bit mispredicted(block_t block);
    return block.true_taken != block.pred.taken ||
        (block.true_taken && block.pred.end_offset != sq_hw_t'(block.true_end));
  endfunction

  function automatic sq_pred_update_t update_of(block_t block);
    sq_pred_update_t u;
    u = '0;
    u.valid = !block.empty;
    u.pc = block.pc;
    u.pd = block.pd;
    u.taken = block.true_taken;
    u.end_offset = sq_hw_t'(block.true_end);
    for (int j = 0; j < 2; j++)
      u.br_taken[j] = block.true_taken && block.pd.cfi[j].valid &&
          block.pd.cfi[j].offset == sq_hw_t'(block.true_end);
    u.pred_slots = block.slots;
    u.mispredict = block.true_taken != block.pred.taken;
    for (int s = 0; s < 2; s++) u.meta.tage[s].taken = block.tage[s];
    u.meta.loop = block.meta;
    return u;
  endfunction

  function automatic int find_block(sq_ftq_ptr_t ptr);
    foreach (flight[i]) if (flight[i].ptr == ptr) return i;
    return -1;
  endfunction

  function automatic loop_t random_loop(int unsigned trip, int unsigned blocks);
    loop_t body;
    body.blocks = blocks;
    for (int b = 0; b < 3; b++) begin
      body.base[b] = {4'h0, 44'({$urandom, $urandom})} & ~sq_vaddr_t'(PacketBytes - 1);
      body.start[b] = 0;
    end
    body.start[0] = $urandom_range(PacketHw / 2 - 1);
    body.loop_offset = body.start[body.blocks-1] + 1 +
        $urandom_range(LastHw - body.start[body.blocks-1] - 1);
    body.noise_offset = -1;
    if ($urandom_range(1) == 0 && body.loop_offset > body.start[body.blocks-1])
      body.noise_offset = body.start[body.blocks-1] +
          $urandom_range(body.loop_offset - body.start[body.blocks-1] - 1);
    body.dir = 1'($urandom);
    body.trip = trip;
    return body;
  endfunction

  task automatic engine_start();
    walk_t walk;
    walk.loop = 0;
    walk.block = 0;
    walk.start = loops[0].start[0];
    walk.iter = 0;
    walk.trip = loops[0].trip;
    walk.seq = 0;
    next_walk = walk;
    if (active_loops == 0 || active_loops > loops.size()) active_loops = loops.size();
    next_correct = 1'b1;
    flight.delete();
    s2_valid = 1'b0;
    s1_wait = 0;
    restore_pending = 1'b0;
  endtask

  // One cycle of the BPU and FTQ around the loop predictor. The block in S2 takes its final
  // prediction from the registered S1 results, and S1 holds its successor on that prediction,
  // unless an S2 override squashes it.
  function automatic void engine_prepare();
    int pending;
    bit s1_present;

    // Redirects: 1 mispredict, 2 empty replay, 3 partial replay, 4 override of the S2 block
    engine_kind = 0;
    pending = -1;
    foreach (flight[i]) if (pending < 0 && flight[i].pending) pending = i;
    engine_target = -1;
    engine_partial = 0;
    if (restore_pending) begin
      engine_kind = 0;
    end else if (pending >= 0 && cycles >= flight[pending].redirect_at) begin
      engine_kind = 1;
      engine_target = pending;
    end else if (flight.size() > 0 && pending != 0 && $urandom_range(999) < knob_replay) begin
      engine_target = $urandom_range(((pending >= 0) ? pending : flight.size()) - 1);
      if (flight[engine_target].empty) begin
        engine_target = -1;
      end else if ($urandom_range(1) == 0) begin
        engine_kind = 2;
      end else begin
        engine_partial = LastHw;
        for (int j = 1; j >= 0; j--)
          if (flight[engine_target].pd.cfi[j].valid) engine_partial = flight[engine_target].pd.cfi[j].offset;
        if (engine_partial > flight[engine_target].true_end) engine_partial = flight[engine_target].true_end;
        if (engine_partial > flight[engine_target].walk.start) begin
          engine_partial = flight[engine_target].walk.start + 1 +
              $urandom_range(engine_partial - flight[engine_target].walk.start - 1);
          engine_kind = 3;
        end else begin
          engine_kind = 2;
        end
      end
    end else if (s2_valid && $urandom_range(999) < knob_override) begin
      engine_kind = 4;
    end

    if (knob_enable_toggle > 0 && $urandom_range(99999) < knob_enable_toggle)
      enable_state = !enable_state;

    // S2: final prediction and the advance unless a redirect squashes the block
    if (s2_valid) begin
      predict(s2_block);
      in.s2_valid = 1'b1;
      in.s2_ptr = s2_block.ptr;
      in.s2_pred = s2_block.pred;
      in.advance_valid = !(engine_kind >= 1 && engine_kind <= 3);
    end

    // S1: the successor of the S2 block, or of the last block that left S2
    s1_present = 1'b0;
    engine_staging = 1'b0;
    if (!restore_pending && s1_wait == 0 && !(engine_kind >= 1 && engine_kind <= 3) &&
        flight.size() + s2_valid < FtqEntries) begin
      walk_t walk;
      bit correct;
      walk = next_walk;
      correct = next_correct;
      if (s2_valid) begin
        walk = successor(s2_block.walk, s2_block.pred.taken, s2_block.pred.end_offset);
        correct = s2_block.correct && !mispredicted(s2_block);
      end
      engine_s1_block = make_block(walk, correct);
      s1_present = $urandom_range(99) >= knob_bubble;
    end
    if (s1_present) begin
      engine_s1_block.ptr = alloc_ptr;
      in.lookup_valid = 1'b1;
      in.lookup_pc = (engine_kind == 4) ? {$urandom, $urandom} : engine_s1_block.pc;
      engine_staging = engine_kind != 4;
      in.stage = engine_staging;
      if (engine_staging) void'(take_ptr());
    end

    if (restore_pending) begin
      in.restore_valid = 1'b1;
      in.restore_ptr = restore_saved.restore_ptr;
      in.restore_pc = restore_saved.restore_pc;
      in.restore_meta = restore_saved.restore_meta;
      in.restore_end = restore_saved.restore_end;
      in.restore_taken = restore_saved.restore_taken;
      in.restore_empty = restore_saved.restore_empty;
      restore_pending = 1'b0;
    end

    engine_retiring = 1'b0;
    if (flight.size() > 0 && flight[0].correct && !flight[0].pending &&
        cycles >= flight[0].advanced_at + knob_min_commit && !(engine_kind >= 1 && engine_kind <= 3 && engine_target == 0) &&
        $urandom_range(99) < knob_commit) begin
      engine_retiring = 1'b1;
      in.retire_valid = 1'b1;
      in.retire_ptr = flight[0].ptr;
      in.update = update_of(flight[0]);
    end

  endfunction

  // The engine's half of the cycle after the design and the model have stepped
  function automatic void engine_after();
    block_t named;
    if (engine_retiring) begin
      void'(flight.pop_front());
      engine_target--;
    end

    // The S2 block leaves for the FTQ with its metadata
    if (s2_valid && !(engine_kind >= 1 && engine_kind <= 3)) begin
      s2_block.meta = seen_meta;
      s2_block.meta.other_dir = s2_block.tage[seen_meta.slot];
      s2_block.advanced_at = cycles;
      if (s2_block.correct) begin
        s2_block.pending = mispredicted(s2_block);
        s2_block.redirect_at = cycles + 1 + $urandom_range(knob_redirect_delay);
      end
      next_walk = successor(s2_block.walk, s2_block.pred.taken, s2_block.pred.end_offset);
      next_correct = s2_block.correct && !s2_block.pending;
      if (s2_block.pending) mispredicts++;
      flight.push_back(s2_block);
    end
    s2_valid = engine_staging;
    if (engine_staging) s2_block = engine_s1_block;
    if (s1_wait > 0) s1_wait--;

    if (engine_kind >= 1 && engine_kind <= 3) begin
      while (flight.size() > engine_target + 1) void'(flight.pop_back());
      named = flight[engine_target];
      restore_saved.restore_ptr = named.ptr;
      restore_saved.restore_pc = named.pc;
      restore_saved.restore_meta = named.meta;
      restore_saved.restore_meta.other_dir = 1'b0;
      restore_saved.restore_empty = 1'b0;
      unique case (engine_kind)
        1: begin
          named.pending = 1'b0;
          next_walk = successor(named.walk, named.true_taken, named.true_end);
          redirects++;
        end
        2: begin
          named.empty = 1'b1;
          restore_saved.restore_empty = 1'b1;
          next_walk = named.walk;
          replays++;
        end
        default: begin
          named.true_taken = 1'b0;
          named.true_end = engine_partial - 1;
          next_walk = named.walk;
          next_walk.start = engine_partial;
          next_walk.seq++;
          replays++;
        end
      endcase
      restore_saved.restore_end = sq_hw_t'(named.empty ? $urandom : named.true_end);
      restore_saved.restore_taken = named.empty ? 1'($urandom) : named.true_taken;
      flight[engine_target] = named;
      restore_pending = 1'b1;
      next_correct = 1'b1;
      alloc_ptr = ptr_next(named.ptr);
      s2_valid = 1'b0;
      s1_wait = 1;
    end else if (engine_kind == 4) begin
      // The overridden block's successor reaches S1 two cycles on
      overrides++;
      s2_valid = 1'b0;
      s1_wait = 1;
    end
  endfunction

  task automatic engine_cycle();
    run_cycles(CycleEngine, 1);
  endtask

  initial begin
    cycles_requested = 0;
    forever begin
      wait (cycles_requested != cycles);
      take_armed();
      unique case (cycle_mode)
        CycleEngine: begin
          engine_prepare();
          finish_cycle();
          engine_after();
        end
        CycleHandBlock: hand_block_cycles();
        default: begin
          s2_phase();
          finish_cycle();
        end
      endcase
    end
  end

  task automatic engine_quiet_knobs();
    knob_bubble = 0;
    knob_override = 0;
    knob_replay = 0;
    knob_btb_miss = 0;
    knob_tage_loop_wrong = 0;
    knob_tage_noise_wrong = 0;
    knob_noise_taken = 0;
    knob_commit = 100;
    knob_min_commit = 6;
    knob_redirect_delay = 8;
    knob_trip_change = 0;
    knob_enable_toggle = 0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Counted loops learned to confidence, then exits predicted back to back

  task automatic test_counted(bit dir, int unsigned blocks, int unsigned trip);
    loop_t body;
    int unsigned right_before;
    int unsigned wrong_before;
    test_name = $sformatf("counted loop dir %0d, %0d blocks, trip %0d", dir, blocks, trip);
    do_reset();
    engine_quiet_knobs();
    loops.delete();
    body = random_loop(trip, blocks);
    body.noise_offset = -1;
    body.dir = dir;
    loops.push_back(body);
    active_loops = 1;
    engine_start();
    repeat (60 * (trip + 1) * blocks + 200) engine_cycle();
    mispredicts = 0;
    right_before = dut_right;
    wrong_before = dut_wrong;
    repeat (20 * (trip + 1) * blocks) engine_cycle();
    expect_true(mispredicts == 0, $sformatf("%0d mispredicts after learning", mispredicts));
    expect_true(dut_right - right_before >= 20 * trip, $sformatf(
                "%0d right loop predictions after learning", dut_right - right_before));
    expect_true(dut_wrong == wrong_before, "loop predictions wrong after learning");
  endtask

  // ---------------------------------------------------------------------------------------------
  // The enable bit stops predictions only

  task automatic test_enable();
    loop_t body;
    int unsigned used_before;
    int unsigned right_before;
    test_name = "enable";
    do_reset();
    engine_quiet_knobs();
    loops.delete();
    body = random_loop(9, 1);
    body.noise_offset = -1;
    loops.push_back(body);
    active_loops = 1;
    engine_start();
    repeat (800) engine_cycle();
    expect_true(dut_used > 0, "loop predictions before the disable");

    // The block in S2 was looked up before the disable and may still use its prediction
    enable_state = 1'b0;
    engine_cycle();
    used_before = dut_used;
    mispredicts = 0;
    repeat (600) engine_cycle();
    expect_true(dut_used == used_before, "loop predictions while disabled");
    expect_true(mispredicts > 0, "exits mispredicted while disabled");

    enable_state = 1'b1;
    repeat (60) engine_cycle();
    mispredicts = 0;
    right_before = dut_right;
    repeat (400) engine_cycle();
    expect_true(mispredicts == 0, $sformatf("%0d mispredicts after the enable", mispredicts));
    expect_true(dut_right > right_before, "loop predictions right after the enable");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random loop traffic

  task automatic test_random();
    int unsigned count;
    test_name = "random";
    do_reset();
    engine_quiet_knobs();
    knob_bubble = 10;
    knob_override = 25;
    knob_replay = 8;
    knob_btb_miss = 3;
    knob_tage_loop_wrong = 4;
    knob_tage_noise_wrong = 30;
    knob_noise_taken = 30;
    knob_min_commit = 4;
    knob_redirect_delay = 20;
    knob_trip_change = 100;
    knob_enable_toggle = 20;
    loops.delete();
    // More branches than entries, so that allocation has to age the table
    count = Entries + 8;
    for (int i = 0; i < count; i++)
      loops.push_back(random_loop(1 + $urandom_range(30), ($urandom_range(2) == 0) ? 2 + $urandom_range(1) : 1));
    loops[1].trip = 300;
    // Two packets whose tags fold to one value share the entries of their branches
    loops[11] = loops[0];
    loops[11].blocks = 1;
    loops[11].base[0] = loops[0].base[loops[0].blocks-1] ^ sq_vaddr_t'(PacketBytes) ^
        sq_vaddr_t'(PacketBytes << 12);
    loops[11].start[0] = loops[0].start[loops[0].blocks-1];
    loops[11].trip = 7;
    // A few loops first, so that entries become confident, then all of them
    active_loops = 12;
    engine_start();
    for (int i = 0; i < RandomCycles; i++) begin
      if (i == RandomCycles / 2) active_loops = count;
      if (i % 5000 == 0) begin
        knob_commit = (i % 15000 == 0) ? 95 : (i % 15000 == 5000) ? 50 : 25;
        knob_bubble = (i % 20000 < 10000) ? 10 : 0;
      end
      engine_cycle();
    end
  endtask

  int unsigned seed;
  int unsigned minimum[EvCount];
  int unsigned directed_events[EvCount];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;
    void'($urandom(seed));
    salt = $urandom;
    errors = 0;
    checks = 0;
    cycles = 0;
    dut_right = 0;
    dut_wrong = 0;
    dut_lost = 0;
    dut_desync = 0;
    dut_used = 0;
    mispredicts = 0;
    redirects = 0;
    overrides = 0;
    replays = 0;
    model = new(Small);

    begin
      int unsigned tags[$];
      sq_vaddr_t pcs[$];
      pcs = '{PcA, PcB, PcC, PcD, PcFill, PcNew};
      foreach (pcs[i]) tags.push_back(model.tag_of(pcs[i]));
      if (tags.unique().size() != tags.size()) $fatal(1, "tb: directed branches share a tag");
    end

    test_counted(1'b1, 1, 6);
    test_counted(1'b0, 2, 11);
    test_counted(1'b1, 3, 4);
    test_restore();
    test_marker();
    test_allocation_in_flight();
    test_aging();
    test_wrap();
    test_body_mispredicts();
    test_early_exit_restore();
    test_committed_marker_restore();
    test_clean_restore();
    test_inner_exit_outer_continue();
    test_no_hit_redirect();
    test_useful();
    test_perf_attribution();
    test_enable();
    foreach (directed_events[i]) directed_events[i] = model.events[i];
    test_random();

    // Every case must have been reached
    foreach (minimum[i]) minimum[i] = 20;
    minimum[EvAllocateOverAdvance] = 1;
    minimum[EvAdvanceBeforeMarker] = 1;
    minimum[EvFreeOverflow] = 1;
    minimum[EvResyncWithAdvance] = 1;
    minimum[EvWrong] = 10;
    minimum[EvHeld] = 1;
    minimum[EvUsefulDown] = 10;
    minimum[EvChargeStale] = 5;
    minimum[EvAgingTrained] = 0;
    minimum[EvRestoreAddressNoHit] = 1;
    minimum[EvRestoreOwnUnrecorded] = 1;
    for (int i = 0; i < EvCount; i++) begin
      event_e event_id;
      event_id = event_e'(i);
      $display("tb: %-26s %0d", event_id.name(), model.events[i]);
      if (model.events[i] < minimum[i]) begin
        errors++;
        $display("MISMATCH coverage: %s reached %0d times, fewer than %0d", event_id.name(),
                 model.events[i], minimum[i]);
      end
    end

    // The random case must reach the restore of a resynced entry on its own, and its trained
    // variant
    for (int i = int'(EvRestoreResynced); i <= int'(EvRestoreResyncedTrained); i++) begin
      event_e event_id;
      event_id = event_e'(i);
      $display("tb: %-26s %0d in the random case", event_id.name(),
               model.events[i] - directed_events[i]);
      if (model.events[i] - directed_events[i] < 5) begin
        errors++;
        $display("MISMATCH coverage: random case reached %s %0d times, fewer than 5",
                 event_id.name(), model.events[i] - directed_events[i]);
      end
    end
    $display("tb: %0d cycles, %0d mispredicts, %0d redirects, %0d replays, %0d overrides",
             cycles, mispredicts, redirects, replays, overrides);
    $display("tb: design counted %0d right, %0d wrong, %0d lost, %0d desync", dut_right,
             dut_wrong, dut_lost, dut_desync);
    foreach (test_errors[name]) $display("tb: %0d mismatches in %s", test_errors[name], name);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb: %0d checks failed", errors);
    $finish;
  end

endmodule
