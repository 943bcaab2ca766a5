// Reference predictors and committed-stream statistics for the Squall-IFU testbench
package sq_ref_pkg;
  import sq_pkg::*;

  typedef longint unsigned sq_ref_addr_t;

  // One control-flow instruction of a block
  typedef struct {
    sq_ref_addr_t pc;
    sq_cfi_e kind;
    int unsigned offset;
    bit executed;
    bit taken;
    sq_ref_addr_t target;
  } sq_ref_cfi_t;

  // Return stack checkpoint, as a block keeps it
  typedef struct {
    int unsigned  top;
    sq_ref_addr_t entry;
  } sq_ref_ras_checkpoint_t;

  function automatic sq_cfg_t sq_ref_cfg(bit small_build);
    return small_build ? SqSmallCfg : SqLargeCfg;
  endfunction

  // Bits of direction storage in the reference predictor (bimodal P and H arrays)
  function automatic int unsigned sq_ref_direction_bits(bit small_build);
    sq_cfg_t cfg = sq_ref_cfg(small_build);
    return cfg.BimRows * (cfg.FetchBytes / 2) * 2;
  endfunction

  function automatic bit sq_ref_is_link(int unsigned register_index);
    return (register_index == 1) || (register_index == 5);
  endfunction

  // CFI kind from the raw bits, per the hint table for calls and returns
  function automatic sq_cfi_e sq_ref_cfi_kind(int unsigned insn, bit rvc);
    int unsigned rd;
    int unsigned rs1;
    int unsigned rs2;
    int unsigned opcode;
    int unsigned funct3;
    if (!rvc) begin
      opcode = insn & 'h7f;
      rd = (insn >> 7) & 'h1f;
      rs1 = (insn >> 15) & 'h1f;
      funct3 = (insn >> 12) & 'h7;
      if (opcode == 'h63 && funct3 != 2 && funct3 != 3) return SqCfiBranch;
      if (opcode == 'h6f) return sq_ref_is_link(rd) ? SqCfiCall : SqCfiJump;
      if (opcode == 'h67 && funct3 == 0) begin
        if (!sq_ref_is_link(rd)) return sq_ref_is_link(rs1) ? SqCfiRet : SqCfiInd;
        if (!sq_ref_is_link(rs1) || rd == rs1) return SqCfiIndCall;
        return SqCfiRetCall;
      end
      return SqCfiNone;
    end

    opcode = insn & 'h3;
    funct3 = (insn >> 13) & 'h7;
    rs1 = (insn >> 7) & 'h1f;
    rs2 = (insn >> 2) & 'h1f;
    if (opcode == 1 && funct3 == 5) return SqCfiJump;
    if (opcode == 1 && (funct3 == 6 || funct3 == 7)) return SqCfiBranch;
    if (opcode == 2 && funct3 == 4 && rs2 == 0 && rs1 != 0) begin
      if (((insn >> 12) & 1) == 0) return sq_ref_is_link(rs1) ? SqCfiRet : SqCfiInd;
      return (rs1 == 5) ? SqCfiRetCall : SqCfiIndCall;
    end
    return SqCfiNone;
  endfunction

  // Target of a direct CFI from its encoding
  function automatic sq_ref_addr_t sq_ref_direct_target(sq_ref_addr_t pc, int unsigned insn,
                                                        bit rvc);
    longint offset;
    if (!rvc && (insn & 'h7f) == 'h63) begin
      offset = longint'({{52{insn[31]}}, insn[7], insn[30:25], insn[11:8], 1'b0});
    end else if (!rvc) begin
      offset = longint'({{44{insn[31]}}, insn[19:12], insn[20], insn[30:21], 1'b0});
    end else if (((insn >> 13) & 'h7) == 5) begin
      offset = longint'({
        {53{insn[12]}}, insn[8], insn[10:9], insn[6], insn[7], insn[2], insn[11], insn[5:3], 1'b0
      });
    end else begin
      offset = longint'({{56{insn[12]}}, insn[6:5], insn[2], insn[11:10], insn[4:3], 1'b0});
    end
    return pc + sq_ref_addr_t'(offset);
  endfunction

  function automatic bit sq_ref_is_direct(sq_cfi_e kind);
    return (kind == SqCfiBranch) || (kind == SqCfiJump) || (kind == SqCfiCall);
  endfunction

  // Common statistics and API of the predictor models
  virtual class sq_ref_predictor;
    protected longint unsigned insn_count;
    protected longint unsigned branch_count;
    protected longint unsigned mispredict_count;

    function new();
      insn_count = 0;
      branch_count = 0;
      mispredict_count = 0;
    endfunction

    pure virtual function void commit_insn(sq_ref_addr_t pc, int unsigned insn, bit rvc,
                                           sq_ref_addr_t next_pc);

    function longint unsigned insns();
      return insn_count;
    endfunction

    function longint unsigned cond_branches();
      return branch_count;
    endfunction

    function longint unsigned cond_mispredicts();
      return mispredict_count;
    endfunction

    function real cond_mpki();
      if (insn_count == 0) return 0.0;
      return 1000.0 * real'(mispredict_count) / real'(insn_count);
    endfunction
  endclass

  // Direction predictor interface, so TAGE can stand in for the bimodal later
  virtual class sq_ref_direction;
    pure virtual function bit predict(sq_ref_addr_t block_pc, int unsigned position);
    pure virtual function void train(sq_ref_addr_t block_pc, int unsigned position, bit taken);
    pure virtual function int unsigned storage_bits();
  endclass

  // Split two-bit counters per packet row and halfword position
  class sq_ref_bim extends sq_ref_direction;
    local int unsigned rows;
    local int unsigned positions;
    local int unsigned packet_shift;
    local bit prediction[];
    local bit hysteresis[];

    function new(bit small_build);
      sq_cfg_t cfg = sq_ref_cfg(small_build);
      rows = cfg.BimRows;
      positions = cfg.FetchBytes / 2;
      packet_shift = $clog2(cfg.FetchBytes);
      prediction = new[rows * positions];
      hysteresis = new[rows * positions];
      foreach (prediction[i]) begin
        prediction[i] = 1'b0;
        hysteresis[i] = 1'b0;
      end
    endfunction

    local function int unsigned counter_index(sq_ref_addr_t block_pc, int unsigned position);
      int unsigned row = int'((block_pc >> packet_shift) % sq_ref_addr_t'(rows));
      return row * positions + position;
    endfunction

    virtual function bit predict(sq_ref_addr_t block_pc, int unsigned position);
      return prediction[counter_index(block_pc, position)];
    endfunction

    virtual function void train(sq_ref_addr_t block_pc, int unsigned position, bit taken);
      int unsigned index = counter_index(block_pc, position);
      if (prediction[index] != taken && hysteresis[index] != prediction[index]) begin
        prediction[index] = taken;
      end
      hysteresis[index] = taken;
    endfunction

    virtual function int unsigned storage_bits();
      return 2 * rows * positions;
    endfunction

    function void peek(sq_ref_addr_t block_pc, int unsigned position, output bit p, output bit h);
      int unsigned index = counter_index(block_pc, position);
      p = prediction[index];
      h = hysteresis[index];
    endfunction
  endclass

  // Main BTB: sets x ways of block entries, tagged by packet address and start halfword
  class sq_ref_btb;
    local int unsigned sets;
    local int unsigned ways;
    local int unsigned packet_shift;
    local int unsigned set_bits;
    local sq_btb_entry_t entries[];
    local int unsigned next_victim[];

    function new(bit small_build);
      sq_cfg_t cfg = sq_ref_cfg(small_build);
      sets = cfg.BtbSets;
      ways = cfg.BtbWays;
      packet_shift = $clog2(cfg.FetchBytes);
      set_bits = $clog2(sets);
      entries = new[sets * ways];
      next_victim = new[sets];
      foreach (entries[i]) entries[i] = '0;
      foreach (next_victim[i]) next_victim[i] = 0;
    endfunction

    function int unsigned set_of(sq_ref_addr_t pc);
      return int'((pc >> packet_shift) % sq_ref_addr_t'(sets));
    endfunction

    // The start halfword goes into the top tag bits, so each block start has its own entry.
    function logic [BtbTagBits-1:0] tag_of(sq_ref_addr_t pc);
      logic [BtbTagBits-1:0] tag;
      tag = BtbTagBits'(pc >> (packet_shift + set_bits));
      for (int unsigned b = 1; b < packet_shift; b++) tag[BtbTagBits-b] = tag[BtbTagBits-b] ^ pc[b];
      return tag;
    endfunction

    // A swept entry has tag zero, so a hit also needs a valid slot.
    function bit lookup(sq_ref_addr_t pc, output int unsigned way, output sq_btb_entry_t entry);
      int unsigned   set = set_of(pc);
      sq_btb_entry_t candidate;
      for (int unsigned w = 0; w < ways; w++) begin
        candidate = entries[set*ways+w];
        if (candidate.tag == tag_of(
                pc
            ) && (candidate.slots[0].valid || candidate.slots[1].valid)) begin
          way   = w;
          entry = candidate;
          return 1'b1;
        end
      end
      way   = 0;
      entry = '0;
      return 1'b0;
    endfunction

    // Victim: an empty way first, else round robin per set
    function int unsigned victim(sq_ref_addr_t pc);
      int unsigned   set = set_of(pc);
      int unsigned   way;
      sq_btb_entry_t candidate;
      for (int unsigned w = 0; w < ways; w++) begin
        candidate = entries[set*ways+w];
        if (!candidate.slots[0].valid && !candidate.slots[1].valid) return w;
      end
      way = next_victim[set];
      next_victim[set] = (way + 1) % ways;
      return way;
    endfunction

    function void write(sq_ref_addr_t pc, int unsigned way, sq_btb_entry_t entry);
      entries[set_of(pc)*ways+way] = entry;
    endfunction
  endclass

  // Circular return stack; a checkpoint is the top pointer and the top entry
  class sq_ref_ras;
    local int unsigned depth;
    local int unsigned top_index;
    local sq_ref_addr_t stack[];

    function new(int unsigned entries);
      depth = entries;
      top_index = 0;
      stack = new[depth];
      foreach (stack[i]) stack[i] = 0;
    endfunction

    function void push(sq_ref_addr_t address);
      top_index = (top_index + 1) % depth;
      stack[top_index] = address;
    endfunction

    function sq_ref_addr_t top();
      return stack[top_index];
    endfunction

    function sq_ref_addr_t pop();
      sq_ref_addr_t address = stack[top_index];
      top_index = (top_index + depth - 1) % depth;
      return address;
    endfunction

    function sq_ref_ras_checkpoint_t checkpoint();
      sq_ref_ras_checkpoint_t saved;
      saved.top   = top_index;
      saved.entry = stack[top_index];
      return saved;
    endfunction

    // Entries below the top that a wrong path overwrote stay overwritten, as in the design.
    function void restore(sq_ref_ras_checkpoint_t saved);
      top_index = saved.top;
      stack[top_index] = saved.entry;
    endfunction

    function int unsigned top_pointer();
      return top_index;
    endfunction

    function sq_ref_addr_t entry_at(int unsigned index);
      return stack[index%depth];
    endfunction
  endclass

  // Reference predictor over the committed stream, with instant update.
  // Blocks are formed from the committed instructions, and each conditional branch is predicted by
  // the main BTB and the bimodal counters as they stand when its block starts. The block is then
  // trained the way the commit-order update trains the arrays.
  class sq_ref_model extends sq_ref_predictor;
    local sq_cfg_t cfg;
    local int unsigned fetch_bytes;
    local int unsigned halfwords;
    sq_ref_btb btb;
    sq_ref_direction direction;
    sq_ref_ras ras;

    // Program image by halfword, for pre-decode past the executed path
    local bit [15:0] image[sq_ref_addr_t];

    // Open block
    local bit block_open;
    local sq_ref_addr_t block_start;
    local sq_ref_addr_t block_first_pc;
    local sq_ref_addr_t block_base;
    local sq_ref_cfi_t block_cfis[$];
    local sq_ref_addr_t after_second_pc;
    local bit block_mispredict;
    local bit block_hit;
    local int unsigned block_way;
    local sq_btb_entry_t block_entry;

    // Statistics beyond the common ones
    local longint unsigned block_count;
    local longint unsigned cut_count;
    local longint unsigned btb_write_count;
    local longint unsigned return_count;
    local longint unsigned return_mispredict_count;
    local longint unsigned indirect_mispredict_count;

    function new(bit small_build);
      sq_ref_bim bim;
      super.new();
      cfg = sq_ref_cfg(small_build);
      fetch_bytes = cfg.FetchBytes;
      halfwords = fetch_bytes / 2;
      btb = new(small_build);
      bim = new(small_build);
      direction = bim;
      ras = new(cfg.RasEntries);
      block_open = 1'b0;
      block_count = 0;
      cut_count = 0;
      btb_write_count = 0;
      return_count = 0;
      return_mispredict_count = 0;
      indirect_mispredict_count = 0;
    endfunction

    // Program bytes, so that pre-decode sees code that has not run yet
    function void load_image(sq_ref_addr_t address, const ref byte unsigned bytes[]);
      foreach (bytes[i]) store(address + sq_ref_addr_t'(i), longint'(bytes[i]), 1);
    endfunction

    // Committed store, for code that is written at run time
    function void store(sq_ref_addr_t address, longint unsigned data, int unsigned size);
      sq_ref_addr_t byte_address;
      bit [15:0] halfword;
      for (int unsigned i = 0; i < size; i++) begin
        byte_address = address + sq_ref_addr_t'(i);
        halfword = image.exists(byte_address >> 1) ? image[byte_address>>1] : '0;
        if (byte_address[0]) halfword[15:8] = 8'(data >> (8 * i));
        else halfword[7:0] = 8'(data >> (8 * i));
        image[byte_address>>1] = halfword;
      end
    endfunction

    function longint unsigned blocks();
      return block_count;
    endfunction

    function longint unsigned cuts();
      return cut_count;
    endfunction

    function longint unsigned btb_writes();
      return btb_write_count;
    endfunction

    function longint unsigned returns();
      return return_count;
    endfunction

    function longint unsigned return_mispredicts();
      return return_mispredict_count;
    endfunction

    function longint unsigned indirect_mispredicts();
      return indirect_mispredict_count;
    endfunction

    function int unsigned direction_bits();
      return direction.storage_bits();
    endfunction

    local function sq_ref_addr_t packet_base(sq_ref_addr_t address);
      return address & ~(sq_ref_addr_t'(fetch_bytes) - 1);
    endfunction

    local function int unsigned start_offset();
      return int'((block_start - block_base) >> 1);
    endfunction

    // BTB slot at a halfword offset of the open block, never before its start
    local function bit slot_at(int unsigned offset, output sq_btb_slot_t slot);
      if (!block_hit) return 1'b0;
      for (int i = 0; i < 2; i++) begin
        if (block_entry.slots[i].valid && block_entry.slots[i].offset == sq_hw_t'(offset)) begin
          slot = block_entry.slots[i];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    local function void open_block(sq_ref_addr_t first_pc, sq_ref_addr_t base);
      block_open = 1'b1;
      block_first_pc = first_pc;
      block_base = base;
      block_start = (first_pc < base) ? base : first_pc;
      block_cfis.delete();
      after_second_pc = 0;
      block_mispredict = 1'b0;
      block_hit = btb.lookup(block_start, block_way, block_entry);
      block_count++;
    endfunction

    // Pre-decode of the packet from the block's first instruction to the packet end
    local function void predecode(output sq_ref_cfi_t cfis[$], output bit third);
      sq_ref_addr_t pc;
      sq_ref_addr_t last_halfword;
      int unsigned insn;
      bit rvc;
      sq_cfi_e kind;
      sq_ref_cfi_t cfi;
      cfis.delete();
      third = 1'b0;
      pc = block_first_pc;
      while (image.exists(
          pc >> 1
      )) begin
        insn = int'(image[pc>>1]);
        rvc  = (insn & 'h3) != 'h3;
        if (!rvc && !image.exists((pc >> 1) + 1)) break;
        if (!rvc) insn = insn | (int'(image[(pc>>1)+1]) << 16);
        last_halfword = pc + (rvc ? 0 : 2);
        kind = sq_ref_cfi_kind(insn, rvc);
        if (last_halfword >= block_base + sq_ref_addr_t'(fetch_bytes)) break;

        if (kind != SqCfiNone) begin
          if (cfis.size() == 2) begin
            third = 1'b1;
            break;
          end
          cfi.pc = pc;
          cfi.kind = kind;
          cfi.offset = int'((last_halfword - block_base) >> 1);
          cfi.executed = 1'b0;
          cfi.taken = 1'b0;
          cfi.target = sq_ref_is_direct(kind) ? sq_ref_direct_target(pc, insn, rvc) : 0;
          foreach (block_cfis[i]) begin
            if (block_cfis[i].pc == pc) begin
              cfi.executed = 1'b1;
              cfi.taken = block_cfis[i].taken;
              if (block_cfis[i].taken) cfi.target = block_cfis[i].target;
            end
          end
          cfis.push_back(cfi);
        end
        pc += rvc ? 2 : 4;
      end
    endfunction

    // Commit-order update of the closed block
    local function void close_block();
      sq_ref_cfi_t pd[$];
      bit third;
      bit slots_differ;
      bit pd_valid;
      int unsigned used;
      int unsigned slot_count;
      sq_btb_slot_t slot;
      sq_btb_slot_t predicted[2];
      sq_btb_entry_t entry;
      block_open = 1'b0;
      predecode(pd, third);

      // Slots the lookup used, in offset order
      used = 0;
      predicted[0] = '0;
      predicted[1] = '0;
      if (block_hit) begin
        for (int i = 0; i < 2; i++) begin
          if (block_entry.slots[i].valid && block_entry.slots[i].offset >= sq_hw_t'(start_offset()))
          begin
            predicted[used] = block_entry.slots[i];
            used++;
          end
        end
      end
      slots_differ = 1'b0;
      for (int i = 0; i < 2; i++) begin
        pd_valid = i < pd.size();
        if (predicted[i].valid != pd_valid) slots_differ = 1'b1;
        else if (pd_valid && (predicted[i].offset != sq_hw_t'(pd[i].offset) ||
                              predicted[i].kind != pd[i].kind))
          slots_differ = 1'b1;
      end

      // BTB entry from the pre-decode summary
      if (pd.size() > 0 && (!block_hit || block_mispredict || slots_differ)) begin
        slot_count = 0;
        entry = '0;
        entry.tag = btb.tag_of(block_start);
        entry.cut = third;
        foreach (pd[i]) begin
          if (sq_ref_is_direct(
                  pd[i].kind
              ) && !sq_target_fits(
                  sq_vaddr_t'(block_start), sq_vaddr_t'(pd[i].target)
              ))
            continue;
          slot = '0;
          slot.valid = 1'b1;
          slot.offset = sq_hw_t'(pd[i].offset);
          slot.kind = pd[i].kind;
          if (sq_ref_is_direct(pd[i].kind) || pd[i].taken) begin
            slot.target = sq_target_compress(sq_vaddr_t'(block_start), sq_vaddr_t'(pd[i].target));
          end
          entry.slots[slot_count] = slot;
          slot_count++;
        end
        if (slot_count > 0) begin
          btb.write(block_start, block_hit ? block_way : btb.victim(block_start), entry);
          btb_write_count++;
        end
      end

      // Bimodal training of the executed branches
      foreach (pd[i]) begin
        if (pd[i].kind == SqCfiBranch && pd[i].executed) begin
          direction.train(block_base, pd[i].offset, pd[i].taken);
        end
      end
    endfunction

    virtual function void commit_insn(sq_ref_addr_t pc, int unsigned insn, bit rvc,
                                      sq_ref_addr_t next_pc);
      sq_ref_addr_t length = rvc ? 2 : 4;
      sq_ref_addr_t last_halfword = pc + length - 2;
      sq_ref_addr_t base = packet_base(last_halfword);
      int unsigned offset = int'((last_halfword - base) >> 1);
      bit rvc_bits = (insn & 'h3) != 'h3;
      sq_cfi_e kind;
      bit taken;
      bit predicted_taken;
      bit known;
      sq_btb_slot_t slot;
      sq_ref_cfi_t cfi;

      if (rvc != rvc_bits) $error("sq_ref_model: rvc flag disagrees with insn %08x", insn);
      insn  = rvc ? (insn & 'hffff) : insn;
      kind  = sq_ref_cfi_kind(insn, rvc);
      taken = next_pc != pc + length;
      insn_count++;
      image[pc>>1] = insn[15:0];
      if (!rvc) image[(pc>>1)+1] = insn[31:16];

      // Block boundaries
      if (block_open && base != block_base) close_block();
      if (block_open && kind != SqCfiNone && block_cfis.size() == 2) begin
        close_block();
        cut_count++;
        open_block(after_second_pc, base);
      end
      if (!block_open) open_block(pc, base);

      // Prediction against the state at block start
      if (kind == SqCfiBranch) begin
        predicted_taken = 1'b0;
        if (slot_at(offset, slot) && slot.kind == SqCfiBranch) begin
          predicted_taken = direction.predict(block_base, offset);
        end
        branch_count++;
        if (predicted_taken != taken) begin
          mispredict_count++;
          block_mispredict = 1'b1;
        end
      end else if ((kind == SqCfiInd || kind == SqCfiIndCall) && taken) begin
        known = slot_at(offset, slot) && slot.kind == kind;
        if (!known || sq_target_expand(
                sq_vaddr_t'(block_start), slot.target
            ) != sq_vaddr_t'(next_pc)) begin
          indirect_mispredict_count++;
          block_mispredict = 1'b1;
        end
      end

      // Return stack on the committed path
      if (kind == SqCfiRet || kind == SqCfiRetCall) begin
        return_count++;
        if (ras.pop() != next_pc) begin
          return_mispredict_count++;
          block_mispredict = 1'b1;
        end
      end
      if (kind == SqCfiCall || kind == SqCfiIndCall || kind == SqCfiRetCall) begin
        ras.push(pc + length);
      end

      if (kind != SqCfiNone) begin
        cfi.pc = pc;
        cfi.kind = kind;
        cfi.offset = offset;
        cfi.executed = 1'b1;
        cfi.taken = taken;
        cfi.target = next_pc;
        block_cfis.push_back(cfi);
        if (block_cfis.size() == 2) after_second_pc = pc + length;
      end

      // Block end: taken CFI, any other change of flow, or the packet end
      if (taken || offset == halfwords - 1) close_block();
    endfunction
  endclass

  // Classic gshare with as many bits of two-bit counters as the reference's direction storage.
  // It predicts every conditional branch (no BTB), starts weakly not-taken and updates at once.
  class sq_gshare_model extends sq_ref_predictor;
    local int unsigned index_bits;
    local int unsigned counter_count;
    local longint unsigned history;
    local bit [1:0] counters[];

    function new(bit small_build, int unsigned storage_bits = 0);
      super.new();
      if (storage_bits == 0) storage_bits = sq_ref_direction_bits(small_build);
      counter_count = storage_bits / 2;
      index_bits = $clog2(counter_count);
      if ((1 << index_bits) != counter_count) $error("sq_gshare_model: %0d bits", storage_bits);
      counters = new[counter_count];
      foreach (counters[i]) counters[i] = 2'd1;
      history = 0;
    endfunction

    function int unsigned history_bits();
      return index_bits;
    endfunction

    function int unsigned storage();
      return 2 * counter_count;
    endfunction

    virtual function void commit_insn(sq_ref_addr_t pc, int unsigned insn, bit rvc,
                                      sq_ref_addr_t next_pc);
      sq_ref_addr_t length = rvc ? 2 : 4;
      bit taken = next_pc != pc + length;
      int unsigned index;
      insn_count++;
      if (sq_ref_cfi_kind(rvc ? (insn & 'hffff) : insn, rvc) != SqCfiBranch) return;

      branch_count++;
      index = int'(((pc >> 1) ^ history) % sq_ref_addr_t'(counter_count));
      if (counters[index][1] != taken) mispredict_count++;
      if (taken && counters[index] != 2'd3) counters[index]++;
      if (!taken && counters[index] != 2'd0) counters[index]--;
      history = ((history << 1) | longint'(taken)) % sq_ref_addr_t'(counter_count);
    endfunction
  endclass

endpackage
