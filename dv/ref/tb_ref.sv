// Self-test of the reference models: hashes and folds against their closed forms, the predictor
// rules one at a time, and whole predictors on synthetic committed streams
module tb_ref;
  import sq_pkg::*;
  import sq_ref_pkg::*;
  import sq_ref_lpsc_pkg::*;

  localparam int unsigned Nop = 32'h0000_0013;
  localparam int unsigned CompressedNop = 32'h0000_0001;
  localparam int unsigned Ret = 32'h0000_8082;
  localparam longint unsigned Base = 64'h8000_0000;

  int errors = 0;
  sq_ref_model reference;
  sq_gshare_model gshare;

  function automatic void check(string name, longint unsigned seen, longint unsigned expected);
    if (seen != expected) begin
      $error("%s: seen %0d, expected %0d", name, seen, expected);
      errors++;
    end
  endfunction

  // Encoders
  function automatic int unsigned branch(int unsigned funct3, int unsigned rs1, int unsigned rs2,
                                         longint offset);
    logic [12:0] imm = 13'(offset);
    return {imm[12], imm[10:5], 5'(rs2), 5'(rs1), 3'(funct3), imm[4:1], imm[11], 7'h63};
  endfunction

  function automatic int unsigned jal(int unsigned rd, longint offset);
    logic [20:0] imm = 21'(offset);
    return {imm[20], imm[10:1], imm[11], imm[19:12], 5'(rd), 7'h6f};
  endfunction

  function automatic int unsigned compressed_branch(bit not_zero, int unsigned rs1, longint offset);
    logic [8:0] imm = 9'(offset);
    return {
      16'h0, 2'b11, not_zero, imm[8], imm[4:3], 3'(rs1 - 8), imm[7:6], imm[2:1], imm[5], 2'b01
    };
  endfunction

  function automatic int unsigned jalr(int unsigned rd, int unsigned rs1);
    return {12'h0, 5'(rs1), 3'h0, 5'(rd), 7'h67};
  endfunction

  function automatic void fresh(bit small_build, int unsigned enables = 'hff);
    reference = new(small_build);
    reference.set_enables(enables);
    gshare = new(small_build);
  endfunction

  function automatic void commit(longint unsigned pc, int unsigned insn, longint unsigned next_pc);
    bit rvc = insn[1:0] != 2'b11;
    reference.commit_insn(pc, insn, rvc, next_pc);
    gshare.commit_insn(pc, insn, rvc, next_pc);
  endfunction

  // Encodings and kinds, checked against the assembler's output
  task automatic test_decode();
    int unsigned insn[$] = '{
        32'hfe0094e3,
        32'h00000463,
        32'h001000ef,
        32'h8000006f,
        32'h00008067,
        32'h000280e7,
        32'h000080e7,
        32'h00030067,
        32'h000302e7,
        32'h7e41dfe3,
        32'hb7dd,
        32'haffd,
        32'hd001,
        32'heffd,
        32'h8082,
        32'h8302,
        32'h9282,
        32'h9082,
        32'h9302,
        32'h2085,
        32'h9002,
        32'h808a,
        32'h8282,
        32'h00000013,
        32'h0001
    };
    sq_cfi_e kind[$] = '{
        SqCfiBranch,
        SqCfiBranch,
        SqCfiCall,
        SqCfiJump,
        SqCfiRet,
        SqCfiRetCall,
        SqCfiIndCall,
        SqCfiInd,
        SqCfiIndCall,
        SqCfiBranch,
        SqCfiJump,
        SqCfiJump,
        SqCfiBranch,
        SqCfiBranch,
        SqCfiRet,
        SqCfiInd,
        SqCfiRetCall,
        SqCfiIndCall,
        SqCfiIndCall,
        SqCfiNone,
        SqCfiNone,
        SqCfiNone,
        SqCfiRet,
        SqCfiNone,
        SqCfiNone
    };
    longint offset[$] = '{-24, 8, 2048, -1048576, 0, 0, 0, 0, 0, 4094, -26, 2046, -256, 254};
    foreach (insn[i]) begin
      bit rvc = insn[i][1:0] != 2'b11;
      check($sformatf("kind of %08x", insn[i]), sq_ref_cfi_kind(insn[i], rvc), kind[i]);
      if (i < offset.size() && sq_ref_is_direct(kind[i])) begin
        check($sformatf("target of %08x", insn[i]), sq_ref_direct_target(Base, insn[i], rvc),
              Base + sq_ref_addr_t'(offset[i]));
      end
    end
    check("branch encoder", branch(1, 1, 0, -24), 32'hfe0094e3);
    check("jal encoder", jal(1, 2048), 32'h001000ef);
    check("c.beqz encoder", compressed_branch(0, 8, -256), 32'hd001);
    check("c.bnez encoder", compressed_branch(1, 15, 254), 32'heffd);
  endtask

  // Loop branch, always taken until the exit
  task automatic test_loop(bit small_build);
    int unsigned iterations = 1000;
    fresh(small_build);
    for (int unsigned i = 0; i < iterations; i++) begin
      for (int unsigned k = 0; k < 6; k++) commit(Base + 4 * k, Nop, Base + 4 * k + 4);
      commit(Base + 24, branch(1, 1, 0, -24), (i == iterations - 1) ? Base + 28 : Base);
    end
    commit(Base + 28, Nop, Base + 32);
    check("loop insns", reference.insns(), 7 * iterations + 1);
    check("loop branches", reference.cond_branches(), iterations);
    check("gshare loop branches", gshare.cond_branches(), iterations);

    // Miss, weak not-taken, and the exit
    check("loop reference mispredicts", reference.cond_mispredicts(), 3);

    // One miss per history value until the history saturates, then the exit
    check("loop gshare mispredicts", gshare.cond_mispredicts(), gshare.history_bits() + 2);
  endtask

  // Loop of test_loop with each instruction's allocation and commit cycle from the two functions
  // of the iteration and position; the instant models run the same stream beside the timed ones
  typedef enum int {
    TimingSpaced,
    TimingLagged
  } timing_e;

  function automatic void timed_commit(sq_ref_model timed_reference, sq_gshare_model timed_gshare,
                                       timing_e timing, int unsigned iteration,
                                       int unsigned position, longint unsigned pc,
                                       int unsigned insn, longint unsigned next_pc);
    longint unsigned allocated;
    longint unsigned committed;
    bit rvc = insn[1:0] != 2'b11;
    if (timing == TimingSpaced) begin
      allocated = 100 * iteration + 10 * position;
      committed = allocated + 2;
    end else begin
      allocated = iteration;
      committed = iteration + 100;
    end
    commit(pc, insn, next_pc);
    timed_reference.set_time(allocated, committed);
    timed_reference.commit_insn(pc, insn, rvc, next_pc);
    timed_gshare.set_time(allocated, committed);
    timed_gshare.commit_insn(pc, insn, rvc, next_pc);
  endfunction

  // Updates at the design's timing. Spaced blocks see every older update, so the timed models
  // match the instant ones. Lagged blocks commit 100 cycles after allocation, so with a latency of
  // 6 iteration k sees the updates of iterations before k - 106 only.
  task automatic test_timing(bit small_build, timing_e timing);
    int unsigned iterations = 1000;
    int unsigned blocks_per_iteration = small_build ? 2 : 1;
    string name = (timing == TimingSpaced) ? "spaced" : "lagged";
    sq_ref_model timed_reference = new(small_build);
    sq_gshare_model timed_gshare = new(small_build);
    longint unsigned reference_middle = 0;
    longint unsigned gshare_middle = 0;
    longint unsigned branch_packet = Base + (small_build ? 16 : 0);
    fresh(small_build);
    timed_reference.time_updates();
    timed_gshare.time_updates();
    check("timed latency", timed_reference.update_latency(), 6);
    for (int unsigned i = 0; i < iterations; i++) begin
      for (int unsigned k = 0; k < 6; k++) begin
        timed_commit(timed_reference, timed_gshare, timing, i, k, Base + 4 * k, Nop,
                     Base + 4 * k + 4);
      end
      timed_commit(timed_reference, timed_gshare, timing, i, 6, Base + 24, branch(1, 1, 0, -24),
                   (i == iterations - 1) ? Base + 28 : Base);
      if (timing == TimingLagged && i == 106) begin
        check("lagged mispredicts before the first update lands",
              timed_reference.cond_mispredicts(), 107);
        check("lagged gshare mispredicts before the first update lands",
              timed_gshare.cond_mispredicts(), 107);
        check("lagged updates waiting", timed_reference.pending_updates(),
              107 * blocks_per_iteration);
        check("lagged gshare updates waiting", timed_gshare.pending_updates(), 107);
      end
      if (i == 400) begin
        reference_middle = timed_reference.cond_mispredicts();
        gshare_middle = timed_gshare.cond_mispredicts();
      end
    end
    check({name, " timed insns"}, timed_reference.insns(), 7 * iterations);
    check({name, " timed branches"}, timed_reference.cond_branches(), iterations);
    check({name, " steady state"}, timed_reference.cond_mispredicts() - reference_middle, 1);
    check({name, " gshare steady state"}, timed_gshare.cond_mispredicts() - gshare_middle, 1);
    if (timing == TimingSpaced) begin
      check("spaced reference as instant", timed_reference.cond_mispredicts(),
            reference.cond_mispredicts());
      check("spaced gshare as instant", timed_gshare.cond_mispredicts(), gshare.cond_mispredicts());
      // The last pass ends at its own predicted-taken branch, and no block comes after it
      check("spaced updates waiting", timed_reference.pending_updates(), 1);
    end else begin
      check("lagged reference above instant",
            timed_reference.cond_mispredicts() > reference.cond_mispredicts() + 100, 1);
    end
    check({name, " BTB copies of the loop block"}, timed_reference.btb.copies(branch_packet), 1);
  endtask

  // An update is seen by exactly the blocks allocated more than the latency after its commit
  task automatic test_timing_edge(int unsigned gap);
    sq_ref_model timed_reference = new(1'b0);
    sq_gshare_model timed_gshare = new(1'b0);
    bit landed = gap > 6;
    string name = $sformatf("gap %0d", gap);
    timed_reference.time_updates();
    timed_gshare.time_updates();
    for (int unsigned i = 0; i < 2; i++) begin
      for (int unsigned k = 0; k < 7; k++) begin
        longint unsigned pc = Base + 4 * k;
        int unsigned insn = (k == 6) ? branch(1, 1, 0, -24) : Nop;
        longint unsigned next_pc = (k == 6) ? Base : pc + 4;
        longint unsigned allocated = (i == 0) ? 0 : 10 + gap;
        timed_reference.set_time(allocated, allocated + 10);
        timed_reference.commit_insn(pc, insn, 1'b0, next_pc);
        timed_gshare.set_time(allocated, allocated + 10);
        timed_gshare.commit_insn(pc, insn, 1'b0, next_pc);
        if (i == 1 && k == 0) begin
          check({name, ": update waiting at the next block"}, timed_reference.pending_updates(),
                landed ? 0 : 1);
        end
      end
    end
    check({name, ": gshare updates waiting"}, timed_gshare.pending_updates(), landed ? 1 : 2);
  endtask

  // A third CFI cuts a block after its second. The cut block takes the commit cycle of its second
  // branch and the rest the allocation cycle of its own first instruction, here of another entry.
  task automatic test_timing_cut();
    sq_ref_model timed_reference = new(1'b0);
    longint unsigned pcs[5] = '{Base, Base + 4, Base + 8, Base + 12, Base + 16};
    int unsigned insns[5];
    longint unsigned allocated[5] = '{0, 0, 12, 14, 14};
    longint unsigned committed[5] = '{7, 7, 40, 40, 40};
    insns = '{branch(0, 1, 0, 64), branch(0, 1, 0, 64), Nop, branch(0, 1, 0, 64), jal(0, -16)};
    timed_reference.time_updates();
    foreach (pcs[k]) begin
      timed_reference.set_time(allocated[k], committed[k]);
      timed_reference.commit_insn(pcs[k], insns[k], 1'b0, (k == 4) ? Base : pcs[k] + 4);
      if (k == 3) begin
        check("cut block waits for the rest's allocation", timed_reference.pending_updates(), 1);
      end
    end
    check("cut blocks", timed_reference.cuts(), 1);
    timed_reference.set_time(20, 50);
    timed_reference.commit_insn(Base, insns[0], 1'b0, Base + 4);
    check("cut block landed by its second branch's commit", timed_reference.pending_updates(), 1);
  endtask

  // Branch alternating taken and not taken inside a loop
  task automatic test_alternating(bit small_build, bit tage_enabled);
    int unsigned iterations = 2000;
    longint unsigned gshare_middle;
    longint unsigned reference_middle;
    fresh(small_build, tage_enabled ? 'hff : 'hf7);
    for (int unsigned i = 0; i < iterations; i++) begin
      bit alternate = (i % 2) == 0;
      if (i == iterations / 2) begin
        gshare_middle = gshare.cond_mispredicts();
        reference_middle = reference.cond_mispredicts();
      end
      if (i == iterations - 1) begin
        check("alternating gshare after warm-up", gshare.cond_mispredicts() - gshare_middle, 0);
        if (tage_enabled) begin
          check("alternating reference after warm-up",
                reference.cond_mispredicts() - reference_middle, 0);
        end
      end
      commit(Base, Nop, Base + 4);
      commit(Base + 4, branch(0, 0, 0, 8), alternate ? Base + 12 : Base + 8);
      if (!alternate) commit(Base + 8, Nop, Base + 12);
      commit(Base + 12, Nop, Base + 16);
      commit(Base + 16, branch(1, 1, 0, -16), (i == iterations - 1) ? Base + 20 : Base);
    end
    check("alternating branches", reference.cond_branches(), 2 * iterations);

    // Without TAGE the split counter never leaves not-taken on this pattern, so every taken
    // instance misses.
    if (!tage_enabled) begin
      check("alternating base mispredicts", reference.cond_mispredicts(), iterations / 2 + 3);
    end
  endtask

  // 32-bit loop branch straddling a packet boundary, seen at offset 0 of the later packet
  task automatic test_edge(bit small_build);
    int unsigned iterations = 500;
    longint unsigned packet = Base + 64'h2000;
    longint unsigned loop = packet + 4;
    longint unsigned straddle = packet + 30;
    fresh(small_build);
    for (int unsigned i = 0; i < iterations; i++) begin
      for (longint unsigned pc = loop; pc < straddle; pc += 2) commit(pc, CompressedNop, pc + 2);
      commit(straddle, branch(1, 1, 0, longint'(loop) - longint'(straddle)),
             (i == iterations - 1) ? straddle + 4 : loop);
    end
    check("straddle branches", reference.cond_branches(), iterations);
    check("straddle reference mispredicts", reference.cond_mispredicts(), 3);
  endtask

  // Three branches in one packet: the block is cut after the second
  task automatic test_three(bit small_build);
    int unsigned iterations = 300;
    longint unsigned packet = Base + 64'h3000;
    fresh(small_build);
    for (int unsigned i = 0; i < iterations; i++) begin
      commit(packet, compressed_branch(1, 8, 8), packet + 2);
      commit(packet + 2, compressed_branch(1, 8, 8), packet + 4);
      commit(packet + 4, CompressedNop, packet + 6);
      commit(packet + 6, compressed_branch(1, 8, -6), (i == iterations - 1) ? packet + 8 : packet);
    end
    commit(packet + 8, CompressedNop, packet + 10);
    check("three cuts", reference.cuts(), iterations);
    check("three blocks", reference.blocks(), 2 * iterations);
    begin
      int unsigned   way;
      sq_btb_entry_t entry;
      check("three entry present", reference.btb.lookup(packet, way, entry), 1);
      check("three entry cut", entry.cut, 1);
      check("three entry first slot", entry.slots[0].offset, 0);
      check("three entry second slot", entry.slots[1].offset, 1);
    end

    // The block after the cut has its own BTB entry, tagged by its start halfword. Its branch
    // misses twice while the bimodal counter moves from strongly not-taken, then once at the exit.
    check("three reference mispredicts", reference.cond_mispredicts(), 3);
  endtask

  // Deep call chain from distinct sites, deeper than the return stack. The first return misses
  // the BTB, and the returns below the stack's reach take the BTB's target, the last one seen.
  task automatic test_returns(bit small_build, bit ras_enabled);
    int unsigned depth = 40;
    int unsigned stack_entries = sq_ref_sizes(small_build).ras_entries;
    longint unsigned function_pc = Base + 64'h4000;
    longint unsigned sites = Base + 64'h5000;
    fresh(small_build, ras_enabled ? 'hff : 'hef);
    for (int unsigned i = 0; i < depth; i++) begin
      longint unsigned site = sites + 16 * i;
      commit(site, jal(1, longint'(function_pc) - longint'(site)), function_pc);
    end
    for (int i = int'(depth) - 1; i >= 0; i--) begin
      commit(function_pc, Ret, sites + 16 * i + 4);
    end
    check("returns", reference.returns(), depth);
    check("return mispredicts", reference.return_mispredicts(),
          ras_enabled ? depth - stack_entries + 1 : depth);
  endtask

  // Indirect jumps with far targets, learned by the BTB
  task automatic test_indirect(bit small_build);
    int unsigned iterations = 100;
    longint unsigned source = Base + 64'h6000;
    longint unsigned far = Base + 64'h20_0000;
    fresh(small_build);
    for (int unsigned i = 0; i < iterations; i++) begin
      commit(source, jalr(0, 6), far);
      commit(far, jalr(0, 7), source);
    end
    check("indirect mispredicts", reference.indirect_mispredicts(), 2);
    check("indirect cond branches", reference.cond_branches(), 0);
  endtask

  // Taken branch into the middle of its own packet, then a loop branch after the target.
  // The later block sees only the slots at or after its start offset.
  task automatic test_mid_packet(bit small_build);
    int unsigned iterations = 200;
    longint unsigned packet = Base + 64'h7000;
    byte unsigned bytes[] = new[16];
    int unsigned words[4];
    fresh(small_build);
    words = '{branch(0, 0, 0, 8), Nop, Nop, branch(1, 1, 0, -12)};
    foreach (words[i]) for (int k = 0; k < 4; k++) bytes[4*i+k] = 8'(words[i] >> (8 * k));
    reference.load_image(packet, bytes);
    for (int unsigned i = 0; i < iterations; i++) begin
      commit(packet, words[0], packet + 8);
      commit(packet + 8, Nop, packet + 12);
      commit(packet + 12, words[3], (i == iterations - 1) ? packet + 16 : packet);
    end

    // Each branch misses twice while its counter leaves strongly not-taken; the exit adds one.
    check("mid-packet reference mispredicts", reference.cond_mispredicts(), 5);
  endtask

  // Indirect jump whose target follows the conditional branch before it, in another packet, so
  // that the BTB alone, which keeps the last target, misses every time
  task automatic test_indirect_history(bit small_build, bit indirect_enabled);
    int unsigned iterations = 2000;
    int unsigned fetch_bytes = sq_ref_sizes(small_build).fetch_bytes;
    longint unsigned first = Base + 64'h8000;
    longint unsigned second = first + fetch_bytes;
    longint unsigned left = Base + 64'h9000;
    longint unsigned right = Base + 64'h9100;
    longint unsigned middle;
    fresh(small_build, indirect_enabled ? 'hff : 'hdf);
    for (int unsigned i = 0; i < iterations; i++) begin
      bit alternate = (i % 2) == 0;
      if (i == iterations / 2) middle = reference.indirect_mispredicts();
      commit(first, branch(0, 0, 0, longint'(fetch_bytes)), alternate ? second : first + 4);
      if (!alternate) begin
        for (longint unsigned pc = first + 4; pc < second; pc += 4) commit(pc, Nop, pc + 4);
      end
      commit(second, jalr(0, 6), alternate ? left : right);
      commit(alternate ? left : right, jal(0, longint'(first) - longint'(alternate ? left : right)),
             first);
    end
    check("history indirect jumps", reference.indirects(), iterations);
    if (indirect_enabled) begin
      check("history indirect after warm-up", reference.indirect_mispredicts() - middle, 0);
    end else begin
      check("history indirect from the BTB", reference.indirect_mispredicts(), iterations);
    end
  endtask

  // Deterministic random numbers
  longint unsigned random_state = 64'h0123_4567_89ab_cdef;

  function automatic longint unsigned random64();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return random_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  // Closed forms: bit i of a value, or the i-th newest history bit, goes to bit i mod width
  function automatic int unsigned closed_fold(longint unsigned value, int unsigned value_bits,
                                              int unsigned width);
    int unsigned result = 0;
    for (int unsigned i = 0; i < value_bits; i++) begin
      if (value[i]) result ^= 1 << (i % width);
    end
    return result;
  endfunction

  bit bits[$];

  function automatic int unsigned closed_history_fold(int unsigned length, int unsigned width);
    int unsigned result = 0;
    for (int unsigned i = 0; i < length && i < bits.size(); i++) begin
      if (bits[i]) result ^= 1 << (i % width);
    end
    return result;
  endfunction

  // Sizes from the specification, against the package's configuration
  task automatic test_sizes(bit small_build);
    sq_ref_sizes_t sizes = sq_ref_sizes(small_build);
    sq_cfg_t cfg = sq_ref_cfg(small_build);
    fresh(small_build);
    check("fetch bytes", sizes.fetch_bytes, cfg.FetchBytes);
    check("bimodal rows", sizes.bim_rows, cfg.BimRows);
    check("TAGE tables", sizes.tables, cfg.TageTables);
    check("TAGE rows", sizes.rows, cfg.TageRows);
    check("TAGE index bits", 1 << sizes.index_bits, sizes.rows);
    for (int unsigned t = 0; t < sizes.tables; t++) begin
      check($sformatf("history length of table %0d", t), sizes.history[t], cfg.TageHist[t]);
    end
    check("history buffer", sizes.ghist_bits, cfg.GhistBits);
    check("indirect entries", sizes.ind_entries, cfg.IndirectEntries);
    check("indirect index bits", 1 << sizes.ind_index_bits, sizes.ind_entries);
    for (int unsigned i = 0; i < IndTableCount; i++) begin
      check($sformatf("indirect table %0d history", i), sizes.ind_bound[i], cfg.IndHistTable[i]);
    end
    check("return stack", sizes.ras_entries, cfg.RasEntries);
    check("TAGE row bits", 2 * (TageTag + TageCtrBits + 1), 32);
    check("loop entry bits", sq_ref_loop_entry_bits(small_build), small_build ? 67 : 69);
    check("corrector bits", sq_ref_sc_bits(small_build), small_build ? 6144 : 24576);
    check("direction bits", reference.direction_bits(), small_build ? 80944 : 239776);
    check("gshare storage", gshare.storage(), small_build ? 65536 : 131072);
    check("gshare history", gshare.history_bits(), small_build ? 15 : 16);
  endtask

  // One conditional branch of a committed block, for the loop table's training
  function automatic sq_ref_lpsc_branch_t loop_branch(int unsigned tag, int unsigned offset,
                                                      bit taken, bit tage_taken);
    return '{
        tag: tag,
        offset: offset,
        taken: taken,
        tage_trained: 1'b1,
        slot: 0,
        tage_taken: tage_taken
    };
  endfunction

  // Loop table: allocation, trip and confidence, the committed-stream count, freeing and aging
  task automatic test_loop_rules(bit small_build);
    sq_cfg_t cfg = sq_ref_cfg(small_build);
    sq_ref_loop loop = new(small_build);
    sq_ref_loop_meta_t none = '{default: 0};
    sq_ref_loop_meta_t meta;
    sq_ref_lpsc_branch_t branches[$];
    sq_btb_entry_t entry = '0;
    longint unsigned packet = Base + 64'h3000;
    int unsigned tag = loop.tag_of(packet);
    int unsigned offset = 5;

    // A TAGE mispredict of an unknown branch allocates entry 0, with the outcome as its exit
    branches = '{loop_branch(tag, offset, 1'b1, 1'b0)};
    loop.train(none, branches);
    loop.observe(tag, offset, 1'b1);
    check("loop allocated", loop.entries[0].valid, 1);
    check("loop allocated dir", loop.entries[0].dir, 0);
    check("loop allocated age", loop.entries[0].age, LoopAgeMax);

    // Four runs of six continuing outcomes: the trip is taken, then confirmed three times
    for (int run = 0; run < 4; run++) begin
      for (int i = 0; i < 6; i++) begin
        branches = '{loop_branch(tag, offset, 1'b0, 1'b0)};
        loop.train(none, branches);
        loop.observe(tag, offset, 1'b0);
      end
      branches = '{loop_branch(tag, offset, 1'b1, 1'b0)};
      loop.train(none, branches);
      loop.observe(tag, offset, 1'b1);
      check($sformatf("loop trip after run %0d", run), loop.entries[0].trip, 6);
      check($sformatf("loop conf after run %0d", run), loop.entries[0].conf, run);
    end
    check("loop one allocation", loop.allocations, 1);

    // Bound to a conditional slot at or after the start, predicting from the committed count
    entry.slots[1].valid = 1'b1;
    entry.slots[1].kind = SqCfiBranch;
    entry.slots[1].offset = sq_hw_t'(offset);
    meta = loop.predict(packet, 1'b1, entry, 6, 1'b1);
    check("loop not bound behind the start", meta.hit, 0);
    meta = loop.predict(packet, 1'b1, entry, 2, 1'b1);
    check("loop bound", meta.hit, 1);
    check("loop bound slot", meta.slot, 1);
    check("loop confident", meta.confident, 1);
    check("loop continues at count 0", meta.dir, 0);
    for (int i = 0; i < 6; i++) loop.observe(tag, offset, 1'b0);
    meta = loop.predict(packet, 1'b1, entry, 2, 1'b1);
    check("loop count", meta.count, 6);
    check("loop exit at the trip", meta.dir, 1);
    meta = loop.predict(packet, 1'b1, entry, 2, 1'b0);
    check("loop disabled", meta.used, 0);

    // A used exit prediction on a seventh pass is wrong and clears the confidence
    meta = loop.predict(packet, 1'b1, entry, 2, 1'b1);
    branches = '{loop_branch(tag, offset, 1'b0, 1'b0)};
    for (int i = 0; i < 6; i++) loop.train(none, branches);
    loop.train(meta, branches);
    check("loop wrong clears conf", loop.entries[0].conf, 0);
    check("loop committed", loop.entries[0].committed, 7);

    // An exit takes the new trip, and an exit right after it frees the entry
    branches = '{loop_branch(tag, offset, 1'b1, 1'b0)};
    loop.train(none, branches);
    check("loop new trip", loop.entries[0].trip, 7);
    loop.train(none, branches);
    check("loop freed", loop.entries[0].valid, 0);
    check("loop freed age", loop.entries[0].age, 0);

    // With every entry aged, an allocation ages them all instead
    for (int unsigned e = 0; e < cfg.LoopEntries; e++) begin
      branches = '{loop_branch(e + 1, 2, 1'b1, 1'b0)};
      loop.train(none, branches);
    end
    check("loop table full", loop.entries[cfg.LoopEntries-1].age, LoopAgeMax);
    branches = '{loop_branch(tag, offset, 1'b1, 1'b0)};
    loop.train(none, branches);
    check("loop no victim", loop.entries[0].tag, 1);
    check("loop aged", loop.entries[0].age, LoopAgeMax - 1);
  endtask

  // Loop table: which bound entry leads, the count's saturation, a freed entry's age, and an
  // allocation whose only entries of age 0 were trained by the same block
  task automatic test_loop_lead(bit small_build);
    sq_cfg_t cfg = sq_ref_cfg(small_build);
    sq_ref_loop loop = new(small_build);
    sq_ref_loop_meta_t meta;
    sq_ref_lpsc_branch_t branches[$];
    sq_btb_entry_t entry = '0;
    longint unsigned packet = Base + 64'h6000;
    int unsigned tag = loop.tag_of(packet);
    longint unsigned allocations;

    // Slot 0's entry is young, slot 1's confident, so slot 1's leads until slot 0's is confident
    loop.entries[0] = '{valid: 1, tag: tag, offset: 1, dir: 1, trip: 3, committed: 0, conf: 0,
                        age: 7};
    loop.entries[1] = '{valid: 1, tag: tag, offset: 4, dir: 0, trip: 6, committed: 0,
                        conf: LoopConfMax, age: 7};
    for (int s = 0; s < 2; s++) begin
      entry.slots[s].valid = 1'b1;
      entry.slots[s].kind = SqCfiBranch;
    end
    entry.slots[0].offset = sq_hw_t'(1);
    entry.slots[1].offset = sq_hw_t'(4);
    meta = loop.predict(packet, 1'b1, entry, 0, 1'b1);
    check("loop confident slot 1 leads", meta.slot, 1);
    check("loop confident slot 1 entry", meta.entry, 1);
    check("loop confident slot 1 avail", meta.avail, 1);
    loop.entries[0].conf = LoopConfMax;
    meta = loop.predict(packet, 1'b1, entry, 0, 1'b1);
    check("loop confident slot 0 leads", meta.slot, 0);
    loop.entries[0].conf = 0;
    loop.entries[1].conf = 0;
    meta = loop.predict(packet, 1'b1, entry, 0, 1'b1);
    check("loop young slot 0 kept", meta.slot, 0);
    check("loop young slot 0 avail", meta.avail, 0);

    // The count stays at 1023 like the design's spec, so a trip of 1023 keeps predicting exits
    for (int i = 0; i < 1100; i++) loop.observe(tag, 4, 1'b0);
    loop.entries[1].conf = LoopConfMax;
    loop.entries[1].trip = LoopCountMax;
    meta = loop.predict(packet, 1'b1, entry, 0, 1'b1);
    check("loop count saturates", meta.count, LoopCountMax);
    check("loop exit at a saturated count", meta.exit, 1);

    // A right prediction whose training frees the entry leaves its age at 0
    loop.entries[1].committed = LoopCountMax;
    loop.entries[1].trip = 5;
    meta = loop.predict(packet, 1'b1, entry, 0, 1'b1);
    meta.other_dir = 1'b1;
    branches = '{loop_branch(tag, 4, 1'b0, 1'b1)};
    loop.train(meta, branches);
    check("loop freed at the count limit", loop.entries[1].valid, 0);
    check("loop freed entry keeps age 0", loop.entries[1].age, 0);

    // Every other entry aged: entry 0 has age 0 but trains in the same block, so a new branch
    // allocates nothing and no age falls
    foreach (loop.entries[i]) begin
      if (i == 0) continue;
      loop.entries[i] = '{valid: 1, tag: tag ^ 1, offset: i % 8, dir: 0, trip: 0, committed: 0,
                          conf: 0, age: 3};
    end
    loop.entries[0].age = 0;
    allocations = loop.allocations;
    branches = '{loop_branch(tag, 1, 1'b1, 1'b1), loop_branch(tag, 6, 1'b1, 1'b0)};
    loop.train('{default: 0}, branches);
    check("loop no victim beside a trained entry", loop.allocations, allocations);
    check("loop no aging beside an entry of age 0", loop.entries[cfg.LoopEntries-1].age, 3);
  endtask

  function automatic void check_signed(string name, int seen, int expected);
    if (seen != expected) begin
      $error("%s: seen %0d, expected %0d", name, seen, expected);
      errors++;
    end
  endfunction

  // Usefulness counter: held-back predictions at reset, the moves on disagreements with TAGE and
  // the corrector, saturation, and age and conf on predictions that were there but not used
  task automatic test_loop_useful(bit small_build);
    sq_ref_loop loop = new(small_build);
    sq_ref_loop_meta_t none = '{default: 0};
    sq_ref_loop_meta_t meta;
    sq_ref_loop_meta_t other;
    sq_ref_lpsc_branch_t branches[$];
    sq_btb_entry_t entry = '0;
    longint unsigned packet = Base + 64'h5000;
    int unsigned tag = loop.tag_of(packet);
    int unsigned offset = 3;

    // Entry 0 confident on a trip of 4, its count at 0
    branches = '{loop_branch(tag, offset, 1'b1, 1'b0)};
    loop.train(none, branches);
    for (int run = 0; run < 4; run++) begin
      branches = '{loop_branch(tag, offset, 1'b0, 1'b0)};
      for (int i = 0; i < 4; i++) loop.train(none, branches);
      branches = '{loop_branch(tag, offset, 1'b1, 1'b0)};
      loop.train(none, branches);
    end
    check("useful entry confident", loop.entries[0].conf, LoopConfMax);
    entry.slots[0].valid = 1'b1;
    entry.slots[0].kind = SqCfiBranch;
    entry.slots[0].offset = sq_hw_t'(offset);

    // At -1 after reset the prediction is there but not used
    check_signed("useful after reset", loop.useful, -1);
    meta = loop.predict(packet, 1'b1, entry, 0, 1'b1);
    check("useful held back avail", meta.avail, 1);
    check("useful held back used", meta.used, 0);
    check("useful held back dir", meta.dir, 0);

    // Same direction as TAGE and the corrector: no move, and no age for the entry
    loop.entries[0].age = 2;
    meta.other_dir = meta.dir;
    branches = '{loop_branch(tag, offset, 1'b0, 1'b1)};
    loop.train(meta, branches);
    check_signed("useful on agreement", loop.useful, -1);
    check("useful no age on agreement", loop.entries[0].age, 2);

    // Right against a wrong TAGE and corrector: up to 0, and the unused prediction ages the entry
    meta.other_dir = !meta.dir;
    branches = '{loop_branch(tag, offset, 1'b0, 1'b0)};
    loop.train(meta, branches);
    check_signed("useful up when right", loop.useful, 0);
    check("useful age when right", loop.entries[0].age, 3);
    meta = loop.predict(packet, 1'b1, entry, 0, 1'b1);
    check("useful used at 0", meta.used, 1);
    meta = loop.predict(packet, 1'b1, entry, 0, 1'b0);
    check("useful disabled avail", meta.avail, 1);
    check("useful disabled used", meta.used, 0);

    // Saturation at 7
    meta.other_dir = !meta.dir;
    branches = '{loop_branch(tag, offset, 1'b0, 1'b0)};
    for (int i = 0; i < 10; i++) loop.train(meta, branches);
    check_signed("useful saturates at 7", loop.useful, 7);
    check("useful age saturates", loop.entries[0].age, LoopAgeMax);

    // A predicted exit that was wrong against a right TAGE: down by one, and conf clears
    meta.dir = 1'b1;
    meta.other_dir = 1'b0;
    loop.train(meta, branches);
    check_signed("useful down when wrong", loop.useful, 6);
    check("useful wrong clears conf", loop.entries[0].conf, 0);

    // No move for a block whose bound slot was not reached, or without a prediction there
    branches = '{loop_branch(tag, offset + 1, 1'b0, 1'b0)};
    loop.train(meta, branches);
    check_signed("useful slot not reached", loop.useful, 6);
    other = meta;
    other.avail = 1'b0;
    branches = '{loop_branch(tag, offset, 1'b0, 1'b0)};
    loop.train(other, branches);
    check_signed("useful no prediction", loop.useful, 6);

    // Saturation at -8, also after the entry is freed
    for (int i = 0; i < 6; i++) loop.train(meta, branches);
    check_signed("useful at 0 after six wrong", loop.useful, 0);
    meta = loop.predict(packet, 1'b1, entry, 0, 1'b1);
    check("useful not confident", meta.avail, 0);
    loop.entries[0].valid = 1'b0;
    meta.avail = 1'b1;
    meta.dir = 1'b1;
    meta.other_dir = 1'b0;
    branches = '{loop_branch(tag, offset, 1'b0, 1'b0)};
    for (int i = 0; i < 12; i++) loop.train(meta, branches);
    check_signed("useful saturates at -8", loop.useful, -8);
    check("useful no allocation when TAGE was right", loop.allocations, 1);
  endtask

  // Loop of trip 700 under an outer loop, longer than every TAGE history, so that TAGE and the
  // corrector mispredict every exit. The entry is confident after the fifth exit, the counter
  // holds back the sixth outer pass, then every exit raises it and the loop predicts every pass.
  // The exit block and the jump block after it share the exit's tick. Lagged blocks commit 300
  // cycles after their allocation, so an update lands 306 ticks late: the held window moves along,
  // and the 306 loop blocks after the sixth exit are still held.
  task automatic test_loop_useful_timing(bit small_build);
    int unsigned outer = 12;
    int unsigned trip = 700;
    int unsigned tick = 0;
    int unsigned lag = 300;
    longint unsigned loop_pc = Base + 64'h6000;
    longint unsigned pc;
    longint unsigned next_pc;
    int unsigned insn;
    sq_ref_model lagged = new(small_build);
    fresh(small_build, 'h3ff);
    lagged.set_enables('h3ff);
    lagged.time_updates();
    for (int unsigned o = 0; o < outer; o++) begin
      for (int unsigned k = 0; k <= trip + 1; k++) begin
        for (int unsigned i = 0; i < 3; i++) begin
          if (k <= trip) begin
            pc = loop_pc + 4 * i;
            insn = (i == 2) ? branch(1, 1, 0, -8) : Nop;
            next_pc = (i == 2 && k < trip) ? loop_pc : pc + 4;
          end else begin
            if (i == 2) break;
            pc = loop_pc + 12 + 4 * i;
            insn = (i == 1) ? jal(0, -16) : Nop;
            next_pc = (i == 1) ? loop_pc : pc + 4;
          end
          commit(pc, insn, next_pc);
          lagged.set_time(tick, tick + lag);
          lagged.commit_insn(pc, insn, 1'b0, next_pc);
        end
        if (k != trip) tick++;
        if (tick == lag + 6) begin
          check("useful lagged allocates nothing before landing", lagged.lpsc.loop.allocations, 0);
        end
      end
    end
    check("useful instant held back", reference.lpsc.loop_held, trip + 1);
    check("useful instant loop right", reference.lpsc.loop_right, (outer - 6) * (trip + 1));
    check("useful instant loop wrong", reference.lpsc.loop_wrong, 0);
    check_signed("useful instant", reference.lpsc.loop.useful, outer - 6);
    check("useful lagged held back", lagged.lpsc.loop_held, trip + 1);
    check("useful lagged loop right", lagged.lpsc.loop_right,
          (outer - 6) * (trip + 1) - (lag + 6));
    check("useful lagged loop wrong", lagged.lpsc.loop_wrong, 0);
    check_signed("useful lagged", lagged.lpsc.loop.useful, outer - 7);
  endtask

  // Corrector: sums of votes, inversion against the confidence class, training, threshold
  task automatic test_sc_rules(bit small_build);
    sq_ref_sc sc = new(small_build);
    sq_ref_sc_slot_t meta;
    int unsigned index[ScTables] = '{3, 77, 200};

    // Counters at 0 vote +1 each, so the corrector leans taken below the threshold
    meta = sc.predict(Base, index, 0, 1'b0, 1'b0, 1'b1);
    check("corrector sum at reset", meta.sum, 4);
    check("corrector leaves TAGE below the threshold", meta.invert, 0);
    meta = sc.predict(Base, index, 0, 1'b0, 1'b0, 1'b0);
    check("corrector disabled reads nothing", meta.read, 0);

    // Four not-taken outcomes take every counter to -4, a sum of -28
    for (int i = 0; i < 4; i++) begin
      meta = sc.predict(Base, index, 0, 1'b1, 1'b0, 1'b1);
      sc.train(meta, 1'b0);
    end
    meta = sc.predict(Base, index, 0, 1'b1, 1'b0, 1'b1);
    check("corrector sum after training", longint'(-meta.sum), 28);
    check("corrector inverts a weak TAGE", meta.invert, 1);
    meta = sc.predict(Base, index, 0, 1'b1, 1'b1, 1'b1);
    check("corrector leaves a strong TAGE", meta.invert, 0);
    meta = sc.predict(Base, index, 1, 1'b1, 1'b0, 1'b1);
    check("corrector slot 1 untouched", meta.sum, 4);

    // The last three trainings disagreed with TAGE rightly and below the threshold. Then 34
    // wrong disagreements, on fresh counters, take the counter to 31 and raise the threshold.
    check("corrector threshold counter after training", longint'(-sc.threshold_counter), 3);
    for (int unsigned i = 0; i < 34; i++) begin
      meta = sc.predict(Base + 64'h400 + 2 * i, '{i + 100, i + 140, i + 180}, 1, 1'b0, 1'b0, 1'b1);
      sc.train(meta, 1'b0);
    end
    check("corrector threshold", sc.threshold, ScThresholdReset + 1);
    check("corrector threshold counter", sc.threshold_counter, 0);
  endtask

  // Folds kept by shifting, against the closed form over the bit list
  task automatic test_folds(bit small_build);
    sq_ref_sizes_t sizes = sq_ref_sizes(small_build);
    sq_ref_history history = new(sizes);
    int unsigned   failures = 0;
    int unsigned   adds = 3 * sizes.ghist_bits;
    bits.delete();
    for (int unsigned n = 0; n < adds; n++) begin
      // Random bits, then a long run of ones, so that every fold sees both
      bit taken = (n < 2 * sizes.ghist_bits) ? random64() >> 63 : 1'b1;
      history.add(taken);
      bits.push_front(taken);
      for (int unsigned t = 0; t < sizes.tables; t++) begin
        int unsigned length = sizes.history[t];
        if (history.fold_index[t] != closed_history_fold(
                length, sizes.index_bits
            ) || history.fold_tag0[t] != closed_history_fold(
                length, TageTag
            ) || history.fold_tag1[t] != closed_history_fold(
                length, TageTag1
            )) begin
          if (failures == 0) $error("folds of table %0d differ after %0d bits", t, n + 1);
          failures++;
        end
      end
      if (history.newest(
              0
          ) != taken || history.newest(
              n % sizes.ghist_bits
          ) != bits[n%sizes.ghist_bits])
        failures++;
      if (history.buffer_pointer() != (n + 1) % sizes.ghist_bits) failures++;
    end
    check("fold mismatches", failures, 0);
  endtask

  // Table hashes against the closed form, with folds from the bit list
  task automatic test_hashes(bit small_build);
    sq_ref_sizes_t sizes = sq_ref_sizes(small_build);
    sq_ref_history history = new(sizes);
    sq_ref_tage tage = new(sizes);
    sq_ref_indirect indirect = new(sizes);
    int unsigned failures = 0;
    int unsigned widths[4] = '{sizes.index_bits, TageTag, sizes.ind_index_bits, IndTag};
    bits.delete();
    for (int unsigned n = 0; n < 1500; n++) begin
      bit taken = random64() >> 63;
      longint unsigned pc = random64() & 64'hffff_ffff_fffe;
      longint unsigned address = pc >> 1;
      history.add(taken);
      bits.push_front(taken);
      for (int unsigned t = 0; t < sizes.tables; t++) begin
        int unsigned length = sizes.history[t];
        int unsigned index = closed_fold(
            address, 47, sizes.index_bits
        ) ^ closed_history_fold(
            length, sizes.index_bits
        );
        int unsigned tag = (closed_fold(
            address >> sizes.index_bits, 47 - sizes.index_bits, TageTag
        ) ^ closed_history_fold(
            length, TageTag
        ) ^ (closed_history_fold(
            length, TageTag1
        ) << 1)) & 'hfff;
        if (tage.index_of(pc, history, t) != index || tage.tag_of(pc, history, t) != tag) begin
          if (failures == 0) $error("TAGE table %0d hash of %h differs", t, pc);
          failures++;
        end
      end
      for (int unsigned i = 0; i < IndTableCount; i++) begin
        int unsigned length = sizes.history[sizes.ind_bound[i]];
        int unsigned index = closed_fold(
            address, 47, sizes.ind_index_bits
        ) ^ closed_fold(
            closed_history_fold(length, sizes.index_bits), sizes.index_bits, sizes.ind_index_bits
        );
        int unsigned tag = closed_fold(
            address >> sizes.ind_index_bits, 47 - sizes.ind_index_bits, IndTag
        ) ^ closed_fold(
            closed_history_fold(length, TageTag), TageTag, IndTag
        );
        if (indirect.index_of(
                pc, history, i
            ) != index || indirect.tag_of(
                pc, history, i
            ) != tag) begin
          if (failures == 0) $error("indirect table %0d hash of %h differs", i, pc);
          failures++;
        end
      end

      // The package's chunk fold, which the design's hashes use
      foreach (widths[w]) begin
        if (int'(sq_chunk_fold(
                47'(address), widths[w]
            )) != closed_fold(
                address, 47, widths[w]
            )) begin
          if (failures == 0)
            $error("sq_chunk_fold of %h into %0d bits differs", address, widths[w]);
          failures++;
        end
      end
    end
    check("hash mismatches", failures, 0);
  endtask

  // A PC whose tag in every table differs from the swept value, so that empty rows miss
  function automatic longint unsigned clean_pc(sq_ref_tage tage, sq_ref_history history,
                                               int unsigned tables, longint unsigned pc);
    bit clean = 1'b0;
    while (!clean) begin
      clean = 1'b1;
      for (int unsigned t = 0; t < tables; t++) if (tage.tag_of(pc, history, t) == 0) clean = 1'b0;
      if (!clean) pc += 2;
    end
    return pc;
  endfunction

  function automatic void check_entry(string name, sq_ref_tage tage, int unsigned table_index,
                                      int unsigned row, int unsigned slot, int unsigned tag,
                                      int ctr, bit useful);
    int unsigned seen_tag;
    int seen_ctr;
    bit seen_useful;
    tage.peek(table_index, row, slot, seen_tag, seen_ctr, seen_useful);
    check({name, " tag"}, seen_tag, tag);
    check({name, " counter"}, longint'(seen_ctr), longint'(ctr));
    check({name, " useful"}, seen_useful, useful);
  endfunction

  // Provider, alternate, use-alternate counter, update, allocation and aging, one rule at a time
  task automatic test_tage_rules(bit small_build);
    sq_ref_sizes_t sizes = sq_ref_sizes(small_build);
    sq_ref_history history = new(sizes);
    sq_ref_tage tage = new(sizes);
    sq_ref_tage_slot_t meta;
    int unsigned tables = sizes.tables;
    int unsigned all = (1 << tables) - 1;
    int unsigned alternate = 0;
    int unsigned provider = tables - 2;
    int unsigned last = tables - 1;
    int unsigned tag;
    int ctr;
    bit useful;
    longint unsigned pc;
    for (int i = 0; i < 20; i++) history.add(1'(i % 3));
    pc   = clean_pc(tage, history, tables, Base + 64'h12_3456);

    // Empty tables: the base decides, and every entry is free
    meta = tage.predict(pc, history, 0, 1'b1, 1'b1);
    check("empty provider", meta.provider, 0);
    check("empty direction", meta.taken, 1);
    check("empty free", meta.free, all);
    meta = tage.predict(pc, history, 0, 1'b0, 1'b1);
    check("empty direction from base", meta.taken, 0);

    // A new provider gives way to the alternate while the counter is at least 0
    tage.poke(alternate, meta.index[alternate], 0, meta.tag[alternate], 2, 1'b1);
    tage.poke(provider, meta.index[provider], 0, meta.tag[provider], -1, 1'b0);
    meta = tage.predict(pc, history, 0, 1'b0, 1'b1);
    check("provider", meta.provider, provider + 1);
    check("alternate", meta.alternate, alternate + 1);
    check("new provider", meta.fresh, 1);
    check("alternate used", meta.used_alt, 1);
    check("provider direction", meta.provider_taken, 0);
    check("alternate direction", meta.alt_taken, 1);
    check("direction", meta.taken, 1);
    check("free", meta.free, all & ~(1 << alternate));

    // Wrong: the alternate was wrong, the provider right; allocate in the table above
    tage.update(meta, 0, 1'b0);
    check("use-alternate down", longint'(tage.use_alt_counter()), -1);
    check_entry("provider after update", tage, provider, meta.index[provider], 0,
                meta.tag[provider], -2, 1'b1);
    check_entry("allocated", tage, last, meta.index[last], 0, meta.tag[last], -1, 1'b0);
    check_entry("alternate untouched", tage, alternate, meta.index[alternate], 0,
                meta.tag[alternate], 2, 1'b1);
    check("allocations", tage.allocations, 1);

    // Below 0 the new provider decides; as the last table it allocates nothing
    meta = tage.predict(pc, history, 0, 1'b0, 1'b1);
    check("last provider", meta.provider, tables);
    check("last alternate", meta.alternate, provider + 1);
    check("new provider decides", meta.used_alt, 0);
    check("new provider direction", meta.taken, 0);
    tage.update(meta, 0, 1'b1);
    check("use-alternate unchanged", longint'(tage.use_alt_counter()), -1);
    check_entry("last after update", tage, last, meta.index[last], 0, meta.tag[last], 0, 1'b0);
    check("no allocation from the last table", tage.allocations, 1);
    check("no failure from the last table", tage.allocation_failures, 0);

    // Slot 1: no free entry above a missing provider clears every useful bit of that slot only
    for (int unsigned t = 0; t < tables; t++) begin
      tage.poke(t, meta.index[t], 1, meta.tag[t] ^ 1, 1, 1'b1);
    end
    meta = tage.predict(pc, history, 1, 1'b0, 1'b1);
    check("slot 1 provider", meta.provider, 0);
    check("slot 1 free", meta.free, 0);
    tage.update(meta, 1, 1'b1);
    check("allocation failure", tage.allocation_failures, 1);
    for (int unsigned t = 0; t < tables; t++) begin
      check_entry($sformatf("slot 1 table %0d", t), tage, t, meta.index[t], 1, meta.tag[t] ^ 1, 1,
                  1'b0);
    end
    check_entry("slot 0 kept", tage, provider, meta.index[provider], 0, meta.tag[provider], -2,
                1'b1);

    // Without a provider every free table takes the entry, taken as counter 0
    meta = tage.predict(pc, history, 1, 1'b0, 1'b1);
    tage.update(meta, 1, 1'b1);
    for (int unsigned t = 0; t < tables; t++) begin
      check_entry($sformatf("slot 1 allocated in table %0d", t), tage, t, meta.index[t], 1,
                  meta.tag[t], 0, 1'b0);
    end
    check("allocations in every table", tage.allocations, 1 + tables);

    // A table whose entry was useful at prediction is skipped, and the tables above it still
    // take the entry
    tage = new(sizes);
    meta = tage.predict(pc, history, 0, 1'b0, 1'b1);
    tage.poke(1, meta.index[1], 0, meta.tag[1] ^ 1, 2, 1'b1);
    meta = tage.predict(pc, history, 0, 1'b0, 1'b1);
    check("free without table 1", meta.free, all & ~2);
    tage.update(meta, 0, 1'b1);
    check_entry("table 0 allocated", tage, 0, meta.index[0], 0, meta.tag[0], 0, 1'b0);
    check_entry("useful table 1 kept", tage, 1, meta.index[1], 0, meta.tag[1] ^ 1, 2, 1'b1);
    for (int unsigned t = 2; t < tables; t++) begin
      check_entry($sformatf("table %0d allocated past the useful one", t), tage, t, meta.index[t],
                  0, meta.tag[t], 0, 1'b0);
    end
    check("allocations past the useful one", tage.allocations, tables - 1);
    check("no failure past the useful one", tage.allocation_failures, 0);

    // Saturation, and the useful bit when provider and alternate differ
    tage = new(sizes);
    meta = tage.predict(pc, history, 0, 1'b1, 1'b1);
    tage.poke(1, meta.index[1], 0, meta.tag[1], 3, 1'b0);
    meta = tage.predict(pc, history, 0, 1'b1, 1'b1);
    tage.update(meta, 0, 1'b1);
    check_entry("counter at 3", tage, 1, meta.index[1], 0, meta.tag[1], 3, 1'b0);
    tage.poke(1, meta.index[1], 0, meta.tag[1], -4, 1'b0);
    meta = tage.predict(pc, history, 0, 1'b1, 1'b1);
    tage.update(meta, 0, 1'b0);
    check_entry("counter at -4, right", tage, 1, meta.index[1], 0, meta.tag[1], -4, 1'b1);
    meta = tage.predict(pc, history, 0, 1'b1, 1'b1);
    check("useful provider decides", meta.taken, 0);
    tage.update(meta, 0, 1'b1);
    check_entry("counter at -4, wrong", tage, 1, meta.index[1], 0, meta.tag[1], -3, 1'b0);
    for (int unsigned t = 2; t < tables; t++) begin
      check_entry($sformatf("allocated above in table %0d", t), tage, t, meta.index[t], 0,
                  meta.tag[t], 0, 1'b0);
    end

    // The use-alternate counter saturates at 7 and -8
    tage = new(sizes);
    meta = tage.predict(pc, history, 0, 1'b0, 1'b1);
    for (int i = 0; i < 40; i++) begin
      // Only table 0 matches, as a new provider, whatever the last update allocated
      tage.poke(0, meta.index[0], 0, meta.tag[0], 0, 1'b0);
      for (int unsigned t = 1; t < tables; t++) begin
        tage.poke(t, meta.index[t], 0, meta.tag[t] ^ 1, 0, 1'b0);
      end
      meta = tage.predict(pc, history, 0, 1'b0, 1'b1);
      tage.update(meta, 0, i >= 20);
      if (i == 19) check("use-alternate at 7", longint'(tage.use_alt_counter()), 7);
    end
    check("use-alternate at -8", longint'(tage.use_alt_counter()), -8);

    // Aging clears every useful bit once per period of updating blocks
    tage = new(sizes);
    tage.poke(0, 5, 0, 1, 0, 1'b1);
    tage.poke(last, 7, 1, 1, 0, 1'b1);
    for (int unsigned i = 0; i < AgePeriod - 1; i++) tage.count_update();
    tage.peek(last, 7, 1, tag, ctr, useful);
    check("useful before the period ends", useful, 1);
    tage.count_update();
    check_entry("aged, first table", tage, 0, 5, 0, 1, 0, 1'b0);
    check_entry("aged, last table", tage, last, 7, 1, 1, 0, 1'b0);
    check("useful resets", tage.useful_resets, 1);

    // A disabled TAGE reads nothing and takes the base
    tage.poke(0, meta.index[0], 0, meta.tag[0], 3, 1'b1);
    meta = tage.predict(pc, history, 0, 1'b0, 1'b0);
    check("disabled provider", meta.provider, 0);
    check("disabled direction", meta.taken, 0);
    check("disabled free", meta.free, 0);
  endtask

  function automatic void check_indirect(
      string name, sq_ref_indirect indirect, int unsigned table_index, int unsigned index,
      int unsigned tag, int unsigned ctr, longint unsigned target);
    bit seen_valid;
    int unsigned seen_tag;
    int unsigned seen_ctr;
    longint unsigned seen_target;
    indirect.peek(table_index, index, seen_valid, seen_tag, seen_ctr, seen_target);
    check({name, " valid"}, seen_valid, 1);
    check({name, " tag"}, seen_tag, tag);
    check({name, " counter"}, seen_ctr, ctr);
    check({name, " target"}, seen_target, target);
  endfunction

  // Indirect provider, counter, replacement and allocation
  task automatic test_indirect_rules(bit small_build);
    sq_ref_sizes_t sizes = sq_ref_sizes(small_build);
    sq_ref_history history = new(sizes);
    sq_ref_indirect indirect = new(sizes);
    sq_ref_ind_meta_t meta;
    longint unsigned pc = Base + 64'h3456;
    longint unsigned target[5] = '{
        Base + 64'h100,
        Base + 64'h200,
        Base + 64'h300,
        Base + 64'h400,
        Base + 64'h500
    };
    for (int i = 0; i < 700; i++) history.add(1'(random64() >> 63));

    meta = indirect.predict(pc, history, 1'b1);
    check("indirect empty provider", meta.provider, 0);
    check("indirect empty free", meta.free, 3'b111);
    indirect.update(meta, target[0], 1'b0);
    check_indirect("first allocation", indirect, 0, meta.index[0], meta.tag[0], 0, target[0]);

    meta = indirect.predict(pc, history, 1'b1);
    check("indirect provider", meta.provider, 1);
    check("indirect target", meta.target, target[0]);
    check("free at counter 0", meta.free, 3'b111);
    indirect.update(meta, target[0], 1'b1);
    check_indirect("right target", indirect, 0, meta.index[0], meta.tag[0], 1, target[0]);
    check("no allocation when right", indirect.allocations, 1);

    meta = indirect.predict(pc, history, 1'b1);
    check("not free above counter 0", meta.free, 3'b110);
    indirect.update(meta, target[1], 1'b0);
    check_indirect("wrong target lowers", indirect, 0, meta.index[0], meta.tag[0], 0, target[0]);
    check_indirect("allocation above", indirect, 1, meta.index[1], meta.tag[1], 0, target[1]);

    meta = indirect.predict(pc, history, 1'b1);
    check("longer provider", meta.provider, 2);
    check("longer target", meta.target, target[1]);
    indirect.update(meta, target[2], 1'b0);
    check_indirect("counter 0 replaces", indirect, 1, meta.index[1], meta.tag[1], 0, target[2]);
    check_indirect("last table", indirect, 2, meta.index[2], meta.tag[2], 0, target[2]);

    meta = indirect.predict(pc, history, 1'b1);
    check("last provider", meta.provider, 3);
    indirect.update(meta, target[3], 1'b0);
    check_indirect("last replaced", indirect, 2, meta.index[2], meta.tag[2], 0, target[3]);
    check("nothing above the last table", indirect.allocations, 3);

    meta = indirect.predict(pc, history, 1'b0);
    check("disabled indirect provider", meta.provider, 0);
    check("disabled indirect free", meta.free, 0);
    indirect.update(meta, target[4], 1'b0);
    check("disabled indirect allocates nothing", indirect.allocations, 3);
  endtask

  // Push, pop, wrap, depth and restore
  task automatic test_ras();
    sq_ref_ras ras = new(4);
    sq_ref_ras_checkpoint_t saved;
    check("empty stack", ras.top_valid(), 0);
    ras.push(64'h100);
    ras.push(64'h200);
    check("depth after pushes", ras.valid_depth(), 2);
    check("top after pushes", ras.top(), 64'h200);
    saved = ras.checkpoint();

    // A wrong path pops below the checkpoint and overwrites the entry under it
    ras.pop();
    ras.push(64'h300);
    ras.pop();
    ras.pop();
    ras.push(64'h400);
    ras.restore(saved, SqRasPop, 0);
    check("restored and popped depth", ras.valid_depth(), 1);
    check("entry below the top stays overwritten", ras.top(), 64'h400);
    ras.restore(saved, SqRasNone, 0);
    check("restored top", ras.top(), 64'h200);
    check("restored depth", ras.valid_depth(), 2);
    ras.restore(saved, SqRasPopPush, 64'h500);
    check("pop then push", ras.top(), 64'h500);
    check("pop then push depth", ras.valid_depth(), 2);
    check("pop then push pointer", ras.top_pointer(), saved.pointer);

    // Overflow overwrites the oldest, and the depth stops at the size
    ras = new(4);
    for (int i = 0; i < 6; i++) ras.push(64'h1000 + i);
    check("full depth", ras.valid_depth(), 4);
    check("wrapped pointer", ras.top_pointer(), 2);
    for (int i = 5; i >= 2; i--) begin
      check($sformatf("pop %0d valid", i), ras.top_valid(), 1);
      check($sformatf("pop %0d", i), ras.top(), 64'h1000 + i);
      ras.pop();
    end
    check("emptied", ras.top_valid(), 0);
    ras.pop();
    check("pop when empty", ras.valid_depth(), 0);
    check("pointer moves when empty", ras.top_pointer(), 1);
  endtask

  // A timed block ends at its own predicted-taken branch, and at a start that the testbench
  // injected, where the instant model keeps one block per pass. Pass 10 falls through a branch
  // that the model predicts taken, and pass 12 is replayed at that branch.
  task automatic test_timing_blocks();
    sq_ref_model instant = new(1'b0);
    sq_ref_model timed = new(1'b0);
    longint unsigned edge_count = 0;
    longint unsigned pcs[$];
    int unsigned insns[$];
    longint unsigned next_pcs[$];
    timed.time_updates();
    for (int unsigned i = 0; i < 16; i++) begin
      pcs = '{Base, Base + 4};
      insns = '{Nop, branch(1, 1, 0, -4)};
      next_pcs = '{Base + 4, Base};
      if (i == 10) begin
        pcs = '{Base, Base + 4, Base + 8, Base + 12};
        insns = '{Nop, branch(1, 1, 0, -4), Nop, jal(0, -12)};
        next_pcs = '{Base + 4, Base + 8, Base + 12, Base};
      end
      foreach (pcs[k]) begin
        if (i == 12 && k == 1) begin
          instant.start_block();
          timed.start_block();
        end
        edge_count += 10;
        instant.commit_insn(pcs[k], insns[k], 1'b0, next_pcs[k]);
        timed.set_time(edge_count, edge_count + 2);
        timed.commit_insn(pcs[k], insns[k], 1'b0, next_pcs[k]);
      end
    end
    check("instant blocks, one per pass", instant.blocks(), 16);
    check("timed blocks, split at the predicted-taken branch and the replay", timed.blocks(), 18);
  endtask

  // Blocks allocated during the reset sweep predict fall-through, and the swept arrays drop the
  // updates committed meanwhile, so the first pass after the sweep mispredicts too
  task automatic test_timing_sweep();
    sq_ref_model timed = new(1'b0);
    sq_ref_model unswept = new(1'b0);
    sq_gshare_model timed_gshare = new(1'b0);
    longint unsigned allocated;
    timed.time_updates();
    unswept.time_updates();
    timed_gshare.time_updates();
    timed.sweep_from(0);
    timed_gshare.sweep_from(0);
    for (int unsigned i = 0; i < 27; i++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        longint unsigned pc = Base + 4 * k;
        int unsigned insn = (k == 1) ? branch(1, 1, 0, -4) : Nop;
        longint unsigned next_pc = (k == 1) ? Base : pc + 4;
        allocated = 10 * i;
        timed.set_time(allocated, allocated + 2);
        timed.commit_insn(pc, insn, 1'b0, next_pc);
        unswept.set_time(allocated, allocated + 2);
        unswept.commit_insn(pc, insn, 1'b0, next_pc);
        timed_gshare.set_time(allocated, allocated + 2);
        timed_gshare.commit_insn(pc, insn, 1'b0, next_pc);
      end
      if (i == 25) begin
        check("passes allocated during the sweep", timed.cond_mispredicts(), 26);
        check("gshare passes allocated during the sweep", timed_gshare.cond_mispredicts(), 26);
      end
    end
    check("first pass after the sweep", timed.cond_mispredicts(), 27);
    check("gshare first pass after the sweep", timed_gshare.cond_mispredicts(), 27);
    check("the same passes without the sweep", unswept.cond_mispredicts() < 10, 1);
  endtask

  // Program names from trace paths, and the list of random-data programs
  task automatic test_programs();
    check("program name", sq_ref_program_name("/x/progs/databranch.trace") == "databranch", 1);
    check("bare program name", sq_ref_program_name("sort") == "sort", 1);
    check("random data", sq_ref_carries_ratio("databranch"), 0);
    check("history predicts", sq_ref_carries_ratio("bytecode"), 1);
  endtask

  initial begin
    test_decode();
    test_programs();
    test_ras();
    test_timing_edge(6);
    test_timing_edge(7);
    test_timing_cut();
    test_timing_blocks();
    test_timing_sweep();
    for (int build = 0; build < 2; build++) begin
      test_sizes(build[0]);
      test_folds(build[0]);
      test_hashes(build[0]);
      test_tage_rules(build[0]);
      test_loop_rules(build[0]);
      test_loop_lead(build[0]);
      test_loop_useful(build[0]);
      test_loop_useful_timing(build[0]);
      test_sc_rules(build[0]);
      test_indirect_rules(build[0]);
      test_loop(build[0]);
      test_timing(build[0], TimingSpaced);
      test_timing(build[0], TimingLagged);
      test_alternating(build[0], 1'b1);
      test_alternating(build[0], 1'b0);
      test_edge(build[0]);
      test_three(build[0]);
      test_returns(build[0], 1'b1);
      test_returns(build[0], 1'b0);
      test_indirect(build[0]);
      test_indirect_history(build[0], 1'b1);
      test_indirect_history(build[0], 1'b0);
      test_mid_packet(build[0]);
    end
    if (errors == 0) $display("tb_ref: PASS");
    else $fatal(1, "tb_ref: %0d checks failed", errors);
    $finish;
  end
endmodule
