// Self-test of the reference predictor and gshare models on synthetic committed streams
module tb_ref;
  import sq_pkg::*;
  import sq_ref_pkg::*;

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

  function automatic void fresh(bit small_build);
    reference = new(small_build);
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

  // Branch alternating taken and not taken inside a loop
  task automatic test_alternating(bit small_build);
    int unsigned iterations = 2000;
    longint unsigned gshare_middle;
    fresh(small_build);
    for (int unsigned i = 0; i < iterations; i++) begin
      bit alternate = (i % 2) == 0;
      if (i == iterations / 2) gshare_middle = gshare.cond_mispredicts();
      if (i == iterations - 1) begin
        check("alternating gshare after warm-up", gshare.cond_mispredicts() - gshare_middle, 0);
      end
      commit(Base, Nop, Base + 4);
      commit(Base + 4, branch(0, 0, 0, 8), alternate ? Base + 12 : Base + 8);
      if (!alternate) commit(Base + 8, Nop, Base + 12);
      commit(Base + 12, Nop, Base + 16);
      commit(Base + 16, branch(1, 1, 0, -16), (i == iterations - 1) ? Base + 20 : Base);
    end
    check("alternating branches", reference.cond_branches(), 2 * iterations);

    // The split counter never leaves not-taken on this pattern, so every taken instance misses.
    check("alternating reference mispredicts", reference.cond_mispredicts(), iterations / 2 + 3);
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

  // Deep call chain from distinct sites, deeper than the return stack
  task automatic test_returns(bit small_build);
    int unsigned depth = 40;
    int unsigned stack_entries = sq_ref_cfg(small_build).RasEntries;
    longint unsigned function_pc = Base + 64'h4000;
    longint unsigned sites = Base + 64'h5000;
    fresh(small_build);
    for (int unsigned i = 0; i < depth; i++) begin
      longint unsigned site = sites + 16 * i;
      commit(site, jal(1, longint'(function_pc) - longint'(site)), function_pc);
    end
    for (int i = int'(depth) - 1; i >= 0; i--) begin
      commit(function_pc, Ret, sites + 16 * i + 4);
    end
    check("returns", reference.returns(), depth);
    check("return mispredicts", reference.return_mispredicts(), depth - stack_entries);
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

  // Return stack repair keeps only the top pointer and top entry
  task automatic test_ras_repair();
    sq_ref_ras ras = new(4);
    sq_ref_ras_checkpoint_t saved;
    ras.push(64'h100);
    ras.push(64'h200);
    saved = ras.checkpoint();
    void'(ras.pop());
    ras.push(64'h300);
    void'(ras.pop());
    void'(ras.pop());
    ras.push(64'h400);
    ras.restore(saved);
    check("repaired top", ras.pop(), 64'h200);
    check("entry below the top", ras.pop(), 64'h400);
    for (int i = 0; i < 5; i++) ras.push(64'h1000 + i);
    check("wrapped top", ras.pop(), 64'h1004);
    check("wrapped pointer", ras.top_pointer(), 0);
  endtask

  // Sizes
  task automatic test_sizes(bit small_build);
    fresh(small_build);
    check("direction bits", reference.direction_bits(), small_build ? 8192 : 16384);
    check("gshare storage", gshare.storage(), reference.direction_bits());
    check("gshare history", gshare.history_bits(), small_build ? 12 : 13);
  endtask

  initial begin
    test_decode();
    test_ras_repair();
    for (int build = 0; build < 2; build++) begin
      test_sizes(build[0]);
      test_loop(build[0]);
      test_alternating(build[0]);
      test_edge(build[0]);
      test_three(build[0]);
      test_returns(build[0]);
      test_indirect(build[0]);
      test_mid_packet(build[0]);
    end
    if (errors == 0) $display("tb_ref: PASS");
    else $fatal(1, "tb_ref: %0d checks failed", errors);
    $finish;
  end
endmodule
