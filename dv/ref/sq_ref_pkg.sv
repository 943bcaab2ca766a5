// Reference predictors and committed-stream statistics for the Squall-IFU testbench
package sq_ref_pkg;
  import sq_pkg::*;
  import sq_ref_lpsc_pkg::*;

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

  // Return-stack checkpoint: pointer, depth and top entry before a block
  typedef struct {
    int unsigned  pointer;
    int unsigned  depth;
    sq_ref_addr_t top;
  } sq_ref_ras_checkpoint_t;

  // Programs whose branches follow random data. Their conditional MPKI is reported but does not
  // carry the gshare ratio, because no history predicts them.
  localparam int unsigned RandomDataCount = 7;
  localparam string RandomDataPrograms[RandomDataCount] = '{
      "databranch", "deeprec", "bigloop", "loopcount", "looplong", "loopskip", "scbias"
  };

  localparam int unsigned MaxTables = 6;
  localparam int unsigned TageTag = 12;
  localparam int unsigned TageTag1 = 11;
  localparam int TageCtrMin = -4;
  localparam int TageCtrMax = 3;
  localparam int UseAltMin = -8;
  localparam int UseAltMax = 7;
  localparam int unsigned AgePeriod = 1 << 14;
  localparam int unsigned IndTableCount = 3;
  localparam int unsigned IndTag = 10;
  localparam int unsigned IndCtrMax = 3;
  localparam int unsigned HalfwordAddressBits = 47;

  // Cycles from the edge that samples a block's commit until its table update can be seen: an
  // allocation edge later than commit plus this sees it
  localparam int unsigned CommitToTableLatency = 6;

  // CTRL enable bits
  localparam int unsigned EnableBtb = 1;
  localparam int unsigned EnableBim = 2;
  localparam int unsigned EnableTage = 3;
  localparam int unsigned EnableRas = 4;
  localparam int unsigned EnableInd = 5;

  // Reads that the reset sweeps take away: a block allocated during them predicts fall-through
  localparam int unsigned SweptReads = (1 << EnableBtb) | (1 << EnableBim) | (1 << EnableTage) |
      (1 << EnableInd) | (1 << EnableSc);

  // Sizes of the direction, history, return and indirect predictors, per the build table
  typedef struct {
    int unsigned fetch_bytes;
    int unsigned bim_rows;
    int unsigned tables;
    int unsigned rows;
    int unsigned index_bits;
    int unsigned history[MaxTables];
    int unsigned ghist_bits;
    int unsigned ind_entries;
    int unsigned ind_index_bits;
    int unsigned ind_bound[IndTableCount];
    int unsigned ras_entries;
  } sq_ref_sizes_t;

  function automatic sq_cfg_t sq_ref_cfg(bit small_build);
    return small_build ? SqSmallCfg : SqLargeCfg;
  endfunction

  function automatic sq_ref_sizes_t sq_ref_sizes(bit small_build);
    sq_ref_sizes_t sizes;
    if (small_build) begin
      sizes.fetch_bytes = 16;
      sizes.bim_rows = 512;
      sizes.tables = 4;
      sizes.rows = 512;
      sizes.index_bits = 9;
      sizes.history = '{4, 20, 51, 128, 0, 0};
      sizes.ghist_bits = 256;
      sizes.ind_entries = 128;
      sizes.ind_index_bits = 7;
      sizes.ind_bound = '{1, 2, 3};
      sizes.ras_entries = 16;
    end else begin
      sizes.fetch_bytes = 32;
      sizes.bim_rows = 512;
      sizes.tables = 6;
      sizes.rows = 1024;
      sizes.index_bits = 10;
      sizes.history = '{8, 19, 46, 111, 266, 640};
      sizes.ghist_bits = 1024;
      sizes.ind_entries = 256;
      sizes.ind_index_bits = 8;
      sizes.ind_bound = '{1, 3, 5};
      sizes.ras_entries = 32;
    end
    return sizes;
  endfunction

  // Bits of the conditional predictor: bimodal P and H arrays, every TAGE table's tags, counters
  // and useful bits, the corrector's tables and the loop table
  function automatic int unsigned sq_ref_direction_bits(bit small_build);
    sq_ref_sizes_t sizes = sq_ref_sizes(small_build);
    int unsigned   bim_bits = 2 * sizes.bim_rows * (sizes.fetch_bytes / 2);
    int unsigned   slot_bits = TageTag + TageCtrBits + 1;
    return bim_bits + sizes.tables * sizes.rows * 2 * slot_bits + sq_ref_sc_bits(small_build) +
        sq_ref_loop_bits(small_build);
  endfunction

  function automatic bit sq_ref_carries_ratio(string program_name);
    foreach (RandomDataPrograms[i]) begin
      if (RandomDataPrograms[i] == program_name) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Program name from a trace path
  function automatic string sq_ref_program_name(string trace_path);
    int start = 0;
    int stop = trace_path.len();
    for (int i = 0; i < trace_path.len(); i++) begin
      if (trace_path[i] == "/") start = i + 1;
    end
    if (stop - start > 6 && trace_path.substr(stop - 6, stop - 1) == ".trace") stop -= 6;
    return trace_path.substr(start, stop - 1);
  endfunction

  // XOR of the width-bit chunks of a value
  function automatic longint unsigned sq_ref_fold(longint unsigned value, int unsigned width);
    longint unsigned mask = (64'h1 << width) - 1;
    longint unsigned result = 0;
    while (value != 0) begin
      result ^= value & mask;
      value >>= width;
    end
    return result;
  endfunction

  // Bits 47 to 1 of a PC
  function automatic longint unsigned sq_ref_halfword_address(sq_ref_addr_t pc);
    return (pc >> 1) & ((64'h1 << HalfwordAddressBits) - 1);
  endfunction

  function automatic int sq_ref_saturate(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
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

  // Common statistics and API of the predictor models.
  // A timed model predicts a block from tables that hold only the updates of blocks committed more
  // than the latency before the block was allocated. Each committed instruction then carries the
  // allocation and commit cycles of its FTQ entry, given by set_time() just before commit_insn().
  virtual class sq_ref_predictor;
    protected longint unsigned insn_count;
    protected longint unsigned branch_count;
    protected longint unsigned mispredict_count;
    protected bit timed;
    protected int unsigned latency;
    protected bit time_given;
    protected longint unsigned allocated_at;
    protected longint unsigned committed_at;
    protected bit start_pending;
    protected bit sweep_known;
    protected longint unsigned sweep_start;

    function new();
      insn_count = 0;
      branch_count = 0;
      mispredict_count = 0;
      timed = 1'b0;
      latency = 0;
      time_given = 1'b0;
      allocated_at = 0;
      committed_at = 0;
      start_pending = 1'b0;
      sweep_known = 1'b0;
      sweep_start = 0;
    endfunction

    pure virtual function void commit_insn(sq_ref_addr_t pc, int unsigned insn, bit rvc,
                                           sq_ref_addr_t next_pc);

    // Call before the first instruction; the model is instant-update without it
    function void time_updates(int unsigned cycles = CommitToTableLatency);
      timed   = 1'b1;
      latency = cycles;
    endfunction

    function int unsigned update_latency();
      return latency;
    endfunction

    function void set_time(longint unsigned allocated, longint unsigned committed);
      if (committed <= allocated) begin
        $fatal(1, "sq_ref_model: block committed at cycle %0d, not after its allocation at %0d",
               committed, allocated);
      end
      allocated_at = allocated;
      committed_at = committed;
      time_given   = 1'b1;
    endfunction

    // Replay, trap return or restart that the testbench injected before the next instruction: a
    // timed model starts a block there, as the design does
    function void start_block();
      if (timed) start_pending = 1'b1;
    endfunction

    // Edge of the first cycle after reset, from which every array's sweep runs. A timed model
    // predicts fall-through for blocks allocated while a sweep runs and drops the updates that
    // the swept arrays drop.
    function void sweep_from(longint unsigned first_edge);
      sweep_known = timed;
      sweep_start = first_edge;
    endfunction

    // Whether the sweep of an array of that many rows per bank still runs at that edge
    protected function bit swept(longint unsigned at, int unsigned rows_per_bank);
      return sweep_known && at < sweep_start + rows_per_bank;
    endfunction

    // A timed model cannot score an instruction whose cycles it was not given
    protected function void take_time();
      if (!timed) return;
      if (!time_given) begin
        $fatal(1, "sq_ref_model: a timed model committed an instruction without its cycles");
      end
      time_given = 1'b0;
    endfunction

    // The table write of an update committed at that cycle is seen by an allocation at that one
    protected function bit landed(longint unsigned committed, longint unsigned allocated);
      return committed + latency < allocated;
    endfunction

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

  // Split two-bit counters per packet row and halfword position
  class sq_ref_bim;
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

    function bit predict(sq_ref_addr_t block_pc, int unsigned position);
      return prediction[counter_index(block_pc, position)];
    endfunction

    function void train(sq_ref_addr_t block_pc, int unsigned position, bit taken);
      int unsigned index = counter_index(block_pc, position);
      if (prediction[index] != taken && hysteresis[index] != prediction[index]) begin
        prediction[index] = taken;
      end
      hysteresis[index] = taken;
    endfunction

    function int unsigned storage_bits();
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

    // Ways of the set that hold the block's tag with a valid slot, for the self-test
    function int unsigned copies(sq_ref_addr_t pc);
      int unsigned   count = 0;
      sq_btb_entry_t candidate;
      for (int unsigned w = 0; w < ways; w++) begin
        candidate = entries[set_of(pc)*ways+w];
        if (candidate.tag == tag_of(pc) && (candidate.slots[0].valid || candidate.slots[1].valid))
          count++;
      end
      return count;
    endfunction
  endclass


  // Return stack with a pointer and a depth of valid entries; an overflow overwrites the oldest
  class sq_ref_ras;
    local int unsigned  size;
    local int unsigned  pointer;
    local int unsigned  depth;
    local sq_ref_addr_t entries [];

    function new(int unsigned entry_count);
      size = entry_count;
      pointer = 0;
      depth = 0;
      entries = new[size];
      foreach (entries[i]) entries[i] = 0;
    endfunction

    function void push(sq_ref_addr_t address);
      pointer = (pointer + 1) % size;
      entries[pointer] = address;
      if (depth < size) depth++;
    endfunction

    function void pop();
      pointer = (pointer + size - 1) % size;
      if (depth > 0) depth--;
    endfunction

    function void apply(sq_ras_op_e op, sq_ref_addr_t address);
      if (op == SqRasPop || op == SqRasPopPush) pop();
      if (op == SqRasPush || op == SqRasPopPush) push(address);
    endfunction

    function bit top_valid();
      return depth != 0;
    endfunction

    function sq_ref_addr_t top();
      return entries[pointer];
    endfunction

    function int unsigned top_pointer();
      return pointer;
    endfunction

    function int unsigned valid_depth();
      return depth;
    endfunction

    function sq_ref_addr_t entry_at(int unsigned index);
      return entries[index%size];
    endfunction

    function sq_ref_ras_checkpoint_t checkpoint();
      sq_ref_ras_checkpoint_t saved;
      saved.pointer = pointer;
      saved.depth = depth;
      saved.top = entries[pointer];
      return saved;
    endfunction

    // Entries below the top that a wrong path overwrote stay overwritten.
    function void restore(sq_ref_ras_checkpoint_t saved, sq_ras_op_e op, sq_ref_addr_t address);
      pointer = saved.pointer;
      depth = saved.depth;
      entries[pointer] = saved.top;
      apply(op, address);
    endfunction
  endclass

  // Global history of conditional outcomes in a circular buffer, with three folds per TAGE table
  class sq_ref_history;
    local sq_ref_sizes_t sizes;
    local bit buffer[];
    local int unsigned pointer;
    int unsigned fold_index[MaxTables];
    int unsigned fold_tag0[MaxTables];
    int unsigned fold_tag1[MaxTables];

    function new(sq_ref_sizes_t sizes_in);
      sizes  = sizes_in;
      buffer = new[sizes.ghist_bits];
      foreach (buffer[i]) buffer[i] = 1'b0;
      pointer = 0;
      foreach (fold_index[t]) begin
        fold_index[t] = 0;
        fold_tag0[t]  = 0;
        fold_tag1[t]  = 0;
      end
    endfunction

    // Bit i of the history, 0 the newest
    function bit newest(int unsigned i);
      return buffer[(pointer+sizes.ghist_bits-1-(i%sizes.ghist_bits))%sizes.ghist_bits];
    endfunction

    function int unsigned buffer_pointer();
      return pointer;
    endfunction

    local static function int unsigned shift_in(int unsigned fold, int unsigned width, bit incoming,
                                                bit leaving, int unsigned length);
      int unsigned mask = (1 << width) - 1;
      fold = ((fold << 1) | (fold >> (width - 1))) & mask;
      return fold ^ int'(incoming) ^ (int'(leaving) << (length % width));
    endfunction

    function void add(bit taken);
      for (int unsigned t = 0; t < sizes.tables; t++) begin
        int unsigned length = sizes.history[t];
        bit leaving = newest(length - 1);
        fold_index[t] = shift_in(fold_index[t], sizes.index_bits, taken, leaving, length);
        fold_tag0[t]  = shift_in(fold_tag0[t], TageTag, taken, leaving, length);
        fold_tag1[t]  = shift_in(fold_tag1[t], TageTag1, taken, leaving, length);
      end
      buffer[pointer] = taken;
      pointer = (pointer + 1) % sizes.ghist_bits;
    endfunction
  endclass

  // TAGE prediction of one slot, with what its update needs; tables are numbered from 1 here
  // so that 0 can mean the base
  typedef struct {
    int unsigned provider;
    int unsigned alternate;
    int ctr;
    bit useful;
    bit fresh;
    bit provider_taken;
    bit alt_taken;
    bit used_alt;
    bit taken;
    int unsigned free;
    int unsigned index[MaxTables];
    int unsigned tag[MaxTables];
  } sq_ref_tage_slot_t;

  // Tagged tables over the bimodal base; rows of two slots that follow the BTB's slots
  class sq_ref_tage;
    local sq_ref_sizes_t sizes;
    local int unsigned tags[];
    local int counters[];
    local bit useful_bits[];
    local int use_alt;
    local int unsigned aging_count;
    longint unsigned allocations;
    longint unsigned allocation_failures;
    longint unsigned useful_resets;

    function new(sq_ref_sizes_t sizes_in);
      int unsigned entries;
      sizes = sizes_in;
      entries = sizes.tables * sizes.rows * 2;
      tags = new[entries];
      counters = new[entries];
      useful_bits = new[entries];
      foreach (tags[i]) begin
        tags[i] = 0;
        counters[i] = 0;
        useful_bits[i] = 1'b0;
      end
      use_alt = 0;
      aging_count = 0;
      allocations = 0;
      allocation_failures = 0;
      useful_resets = 0;
    endfunction

    local function int unsigned entry(int unsigned table_index, int unsigned row,
                                      int unsigned slot);
      return (table_index * sizes.rows + row) * 2 + slot;
    endfunction

    function int unsigned index_of(sq_ref_addr_t pc, sq_ref_history history,
                                   int unsigned table_index);
      longint unsigned address = sq_ref_halfword_address(pc);
      return int'(sq_ref_fold(address, sizes.index_bits)) ^ history.fold_index[table_index];
    endfunction

    function int unsigned tag_of(sq_ref_addr_t pc, sq_ref_history history,
                                 int unsigned table_index);
      longint unsigned address = sq_ref_halfword_address(pc);
      int unsigned tag = int'(sq_ref_fold(address >> sizes.index_bits, TageTag));
      tag ^= history.fold_tag0[table_index] ^ (history.fold_tag1[table_index] << 1);
      return tag & ((1 << TageTag) - 1);
    endfunction

    function int use_alt_counter();
      return use_alt;
    endfunction

    // Direct access for the self-test
    function void poke(int unsigned table_index, int unsigned row, int unsigned slot,
                       int unsigned tag, int ctr, bit useful);
      int unsigned e = entry(table_index, row, slot);
      tags[e] = tag;
      counters[e] = ctr;
      useful_bits[e] = useful;
    endfunction

    function void peek(int unsigned table_index, int unsigned row, int unsigned slot,
                       output int unsigned tag, output int ctr, output bit useful);
      int unsigned e = entry(table_index, row, slot);
      tag = tags[e];
      ctr = counters[e];
      useful = useful_bits[e];
    endfunction

    function sq_ref_tage_slot_t predict(sq_ref_addr_t pc, sq_ref_history history, int unsigned slot,
                                        bit base, bit enabled);
      sq_ref_tage_slot_t meta;
      int unsigned e;
      meta.provider = 0;
      meta.alternate = 0;
      meta.ctr = 0;
      meta.useful = 1'b0;
      meta.fresh = 1'b0;
      meta.used_alt = 1'b0;
      meta.free = 0;
      for (int unsigned t = 0; t < MaxTables; t++) begin
        meta.index[t] = 0;
        meta.tag[t]   = 0;
      end

      // A disabled TAGE reads nothing, so its update sees no provider and no free entry. The
      // rows are still the block's own, which a useful-bit clear then names.
      for (int unsigned t = 0; t < sizes.tables; t++) begin
        meta.index[t] = index_of(pc, history, t);
        meta.tag[t] = tag_of(pc, history, t);
      end
      if (enabled) begin
        for (int unsigned t = 0; t < sizes.tables; t++) begin
          e = entry(t, meta.index[t], slot);
          if (!useful_bits[e]) meta.free |= 1 << t;
          if (tags[e] == meta.tag[t]) begin
            meta.alternate = meta.provider;
            meta.provider  = t + 1;
          end
        end
      end

      meta.alt_taken = base;
      if (meta.alternate != 0) begin
        meta.alt_taken = counters[entry(meta.alternate-1, meta.index[meta.alternate-1], slot)] >= 0;
      end
      if (meta.provider == 0) begin
        meta.provider_taken = base;
        meta.taken = base;
        return meta;
      end
      e = entry(meta.provider - 1, meta.index[meta.provider-1], slot);
      meta.ctr = counters[e];
      meta.useful = useful_bits[e];
      meta.provider_taken = meta.ctr >= 0;
      meta.fresh = (meta.ctr == 0 || meta.ctr == -1) && !meta.useful;
      meta.used_alt = meta.fresh && use_alt >= 0;
      meta.taken = meta.used_alt ? meta.alt_taken : meta.provider_taken;
      return meta;
    endfunction

    function void update(sq_ref_tage_slot_t meta, int unsigned slot, bit outcome);
      int unsigned e;
      int unsigned first_above = meta.provider;
      bit allocated = 1'b0;

      // Use-alternate counter and provider
      if (meta.provider != 0) begin
        if (meta.fresh && meta.provider_taken != meta.alt_taken) begin
          use_alt = sq_ref_saturate(use_alt + ((meta.alt_taken == outcome) ? 1 : -1), UseAltMin,
                                    UseAltMax);
        end
        e = entry(meta.provider - 1, meta.index[meta.provider-1], slot);
        if (tags[e] == meta.tag[meta.provider-1]) begin
          counters[e] = sq_ref_saturate(counters[e] + (outcome ? 1 : -1), TageCtrMin, TageCtrMax);
          if (meta.provider_taken != meta.alt_taken)
            useful_bits[e] = meta.provider_taken == outcome;
        end
      end

      // Allocation in every free table above the provider
      if (meta.taken == outcome || meta.provider == sizes.tables) return;
      for (int unsigned t = first_above; t < sizes.tables; t++) begin
        if (meta.free[t]) begin
          e = entry(t, meta.index[t], slot);
          tags[e] = meta.tag[t];
          counters[e] = outcome ? 0 : -1;
          useful_bits[e] = 1'b0;
          allocated = 1'b1;
          allocations++;
        end
      end
      if (allocated) return;
      allocation_failures++;
      for (int unsigned t = first_above; t < sizes.tables; t++) begin
        useful_bits[entry(t, meta.index[t], slot)] = 1'b0;
      end
    endfunction

    // Once per committed block that updated TAGE
    function void count_update();
      aging_count++;
      if (aging_count < AgePeriod) return;
      aging_count = 0;
      useful_resets++;
      foreach (useful_bits[i]) useful_bits[i] = 1'b0;
    endfunction
  endclass

  // Indirect prediction of a block, with what its update needs; tables are numbered from 1
  typedef struct {
    int unsigned  provider;
    int unsigned  ctr;
    sq_ref_addr_t target;
    int unsigned  free;
    int unsigned  index[IndTableCount];
    int unsigned  tag[IndTableCount];
  } sq_ref_ind_meta_t;

  // Three tagged target tables, each hashed with the folds of one TAGE table
  class sq_ref_indirect;
    local sq_ref_sizes_t sizes;
    local bit valid[];
    local int unsigned tags[];
    local int unsigned counters[];
    local sq_ref_addr_t targets[];
    longint unsigned allocations;

    function new(sq_ref_sizes_t sizes_in);
      int unsigned entries;
      sizes = sizes_in;
      entries = IndTableCount * sizes.ind_entries;
      valid = new[entries];
      tags = new[entries];
      counters = new[entries];
      targets = new[entries];
      foreach (valid[i]) begin
        valid[i] = 1'b0;
        tags[i] = 0;
        counters[i] = 0;
        targets[i] = 0;
      end
      allocations = 0;
    endfunction

    local function int unsigned entry(int unsigned table_index, int unsigned index);
      return table_index * sizes.ind_entries + index;
    endfunction

    function int unsigned index_of(sq_ref_addr_t pc, sq_ref_history history,
                                   int unsigned table_index);
      longint unsigned address = sq_ref_halfword_address(pc);
      int unsigned bound = sizes.ind_bound[table_index];
      return int'(sq_ref_fold(
          address, sizes.ind_index_bits
      ) ^ sq_ref_fold(
          longint'(history.fold_index[bound]), sizes.ind_index_bits
      ));
    endfunction

    function int unsigned tag_of(sq_ref_addr_t pc, sq_ref_history history,
                                 int unsigned table_index);
      longint unsigned address = sq_ref_halfword_address(pc);
      int unsigned bound = sizes.ind_bound[table_index];
      return int'(sq_ref_fold(
          address >> sizes.ind_index_bits, IndTag
      ) ^ sq_ref_fold(
          longint'(history.fold_tag0[bound]), IndTag
      ));
    endfunction

    function void peek(int unsigned table_index, int unsigned index, output bit entry_valid,
                       output int unsigned tag, output int unsigned ctr,
                       output sq_ref_addr_t target);
      int unsigned e = entry(table_index, index);
      entry_valid = valid[e];
      tag = tags[e];
      ctr = counters[e];
      target = targets[e];
    endfunction

    function sq_ref_ind_meta_t predict(sq_ref_addr_t pc, sq_ref_history history, bit enabled);
      sq_ref_ind_meta_t meta;
      int unsigned e;
      meta.provider = 0;
      meta.ctr = 0;
      meta.target = 0;
      meta.free = 0;
      for (int unsigned t = 0; t < IndTableCount; t++) begin
        meta.index[t] = 0;
        meta.tag[t]   = 0;
        if (enabled) begin
          meta.index[t] = index_of(pc, history, t);
          meta.tag[t] = tag_of(pc, history, t);
          e = entry(t, meta.index[t]);
          if (!valid[e] || counters[e] == 0) meta.free |= 1 << t;
          if (valid[e] && tags[e] == meta.tag[t]) begin
            meta.provider = t + 1;
            meta.ctr = counters[e];
            meta.target = targets[e];
          end
        end
      end
      return meta;
    endfunction

    // Every write is built from the metadata, because a row holds one entry.
    function void update(sq_ref_ind_meta_t meta, sq_ref_addr_t target, bit predicted_right);
      int unsigned e;
      if (meta.provider != 0) begin
        e = entry(meta.provider - 1, meta.index[meta.provider-1]);
        valid[e] = 1'b1;
        tags[e] = meta.tag[meta.provider-1];
        counters[e] = meta.ctr;
        targets[e] = meta.target;
        if (meta.target == target) begin
          if (meta.ctr < IndCtrMax) counters[e] = meta.ctr + 1;
        end else if (meta.ctr != 0) begin
          counters[e] = meta.ctr - 1;
        end else begin
          targets[e] = target;
        end
      end
      if (predicted_right) return;
      for (int unsigned t = meta.provider; t < IndTableCount; t++) begin
        if (meta.free[t]) begin
          e = entry(t, meta.index[t]);
          valid[e] = 1'b1;
          tags[e] = meta.tag[t];
          counters[e] = 0;
          targets[e] = target;
          allocations++;
          return;
        end
      end
    endfunction
  endclass

  // Commit update of a closed block: its prediction-time reads, its pre-decode summary and its
  // outcome, kept until the tables take it
  typedef struct {
    longint unsigned committed;
    sq_ref_addr_t start;
    sq_ref_addr_t base;
    bit hit;
    int unsigned way;
    sq_btb_entry_t entry;
    bit mispredict;
    sq_ref_tage_slot_t tage[2];
    sq_ref_lpsc_meta_t lpsc;
    sq_ref_ind_meta_t ind;
    bit ind_right;
    bit last_valid;
    sq_ref_cfi_t last;
    sq_ref_cfi_t pd[2];
    int unsigned pd_count;
    bit third;
  } sq_ref_update_t;

  // Reference predictor over the committed stream.
  // Blocks are formed from the committed instructions. Each block is predicted by the BTB, TAGE
  // over the bimodal base, the return stack and the indirect predictor, with the history of every
  // conditional branch committed before it, and is then trained the way the commit-order update
  // trains the arrays. With instant update the tables hold the updates of every block before it.
  // A timed model keeps each update until the first block allocated more than the latency after
  // the update's commit, so a block sees exactly the updates that the rule lets it see. A block
  // takes the allocation cycle of its first instruction and the commit cycle of its last. A timed
  // block also ends at its own predicted-taken branch and before an injected start, and the timed
  // model has the reset sweep, as the design's blocks do.
  class sq_ref_model extends sq_ref_predictor;
    local sq_ref_sizes_t sizes;
    local int unsigned fetch_bytes;
    local int unsigned halfwords;
    local int unsigned enables;
    local int unsigned block_enables;

    // Sweep length of each array, one row per bank per cycle
    local int unsigned sweep_btb;
    local int unsigned sweep_bim;
    local int unsigned sweep_tage;
    local int unsigned sweep_ind;
    local int unsigned sweep_sc;
    local int unsigned sweep_longest;

    sq_ref_btb btb;
    sq_ref_bim bim;
    sq_ref_tage tage;
    sq_ref_indirect indirect;
    sq_ref_history history;
    sq_ref_ras ras;
    sq_ref_lpsc lpsc;

    // Program image by halfword, for pre-decode past the executed path
    local bit [15:0] image[sq_ref_addr_t];

    // Open block
    local bit block_open;
    local sq_ref_addr_t block_start;
    local sq_ref_addr_t block_first_pc;
    local sq_ref_addr_t block_base;
    local sq_ref_cfi_t block_cfis[$];
    local sq_ref_addr_t after_second_pc;
    local longint unsigned second_committed;
    local longint unsigned after_second_allocated;
    local bit block_mispredict;
    local bit block_hit;
    local int unsigned block_way;
    local sq_btb_entry_t block_entry;
    local sq_ref_tage_slot_t block_tage[2];
    local sq_ref_ind_meta_t block_ind;
    local bit block_ind_right;
    local longint unsigned block_committed;

    // Updates of closed blocks that the tables have not taken yet, in commit order
    local sq_ref_update_t pending[$];

    // Statistics beyond the common ones
    local longint unsigned block_count;
    local longint unsigned cut_count;
    local longint unsigned btb_write_count;
    local longint unsigned return_count;
    local longint unsigned return_mispredict_count;
    local longint unsigned indirect_count;
    local longint unsigned indirect_mispredict_count;
    local longint unsigned provider_count;

    // Conditional branches and mispredicts per branch PC
    longint unsigned branches_at[sq_ref_addr_t];
    longint unsigned mispredicts_at[sq_ref_addr_t];

    function new(bit small_build);
      sq_cfg_t cfg;
      super.new();
      cfg = sq_ref_cfg(small_build);
      sizes = sq_ref_sizes(small_build);
      fetch_bytes = sizes.fetch_bytes;
      sweep_btb = cfg.BtbSets / cfg.PredBanks;
      sweep_bim = cfg.BimRows / cfg.PredBanks;
      sweep_tage = sizes.rows / cfg.PredBanks;
      sweep_ind = sizes.ind_entries / cfg.PredBanks;
      sweep_sc = cfg.ScRows;
      sweep_longest = sweep_btb;
      if (sweep_bim > sweep_longest) sweep_longest = sweep_bim;
      if (sweep_tage > sweep_longest) sweep_longest = sweep_tage;
      if (sweep_ind > sweep_longest) sweep_longest = sweep_ind;
      if (sweep_sc > sweep_longest) sweep_longest = sweep_sc;
      halfwords = fetch_bytes / 2;
      enables = 'h3ff;
      block_enables = enables;
      btb = new(small_build);
      bim = new(small_build);
      tage = new(sizes);
      indirect = new(sizes);
      history = new(sizes);
      ras = new(sizes.ras_entries);
      lpsc = new(small_build);
      block_open = 1'b0;
      block_committed = 0;
      second_committed = 0;
      after_second_allocated = 0;
      block_count = 0;
      cut_count = 0;
      btb_write_count = 0;
      return_count = 0;
      return_mispredict_count = 0;
      indirect_count = 0;
      indirect_mispredict_count = 0;
      provider_count = 0;
    endfunction

    // CTRL enable bits, taken by the next block that opens; a disabled predictor goes on training
    function void set_enables(int unsigned ctrl);
      enables = ctrl;
    endfunction

    local function bit enabled(int unsigned enable_bit);
      return block_enables[enable_bit];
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

    function longint unsigned indirects();
      return indirect_count;
    endfunction

    function longint unsigned indirect_mispredicts();
      return indirect_mispredict_count;
    endfunction

    // Conditional branches whose direction came from a tagged table
    function longint unsigned tage_provided();
      return provider_count;
    endfunction

    function int unsigned direction_bits();
      return sq_ref_direction_bits(fetch_bytes == 16);
    endfunction

    local function real per_thousand(longint unsigned count);
      if (insn_count == 0) return 0.0;
      return 1000.0 * real'(count) / real'(insn_count);
    endfunction

    function real return_mpki();
      return per_thousand(return_mispredict_count);
    endfunction

    function real indirect_mpki();
      return per_thousand(indirect_mispredict_count);
    endfunction

    local function sq_ref_addr_t packet_base(sq_ref_addr_t address);
      return address & ~(sq_ref_addr_t'(fetch_bytes) - 1);
    endfunction

    local function int unsigned start_offset();
      return int'((block_start - block_base) >> 1);
    endfunction

    // BTB slot of the open block at a halfword offset, never one before the block's start
    local function bit slot_at(int unsigned offset, output sq_btb_slot_t slot,
                               output int unsigned index);
      index = 0;
      if (!block_hit) return 1'b0;
      for (int i = 0; i < 2; i++) begin
        if (block_entry.slots[i].valid && block_entry.slots[i].offset == sq_hw_t'(offset) &&
            block_entry.slots[i].offset >= sq_hw_t'(start_offset())) begin
          slot  = block_entry.slots[i];
          index = i;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    local static function bit slot_used_by(bit hit, sq_btb_entry_t entry, int unsigned start,
                                           int unsigned index);
      return hit && entry.slots[index].valid && entry.slots[index].offset >= sq_hw_t'(start);
    endfunction

    local function bit slot_used(int unsigned index);
      return slot_used_by(block_hit, block_entry, start_offset(), index);
    endfunction

    // Updates whose table write comes before this block's allocation
    local function void take_landed_updates(longint unsigned allocated);
      while (pending.size() > 0 && landed(pending[0].committed, allocated)) begin
        apply_update(pending.pop_front());
      end
    endfunction

    local function void open_block(sq_ref_addr_t first_pc, sq_ref_addr_t base,
                                   longint unsigned allocated);
      bit base_taken;
      if (timed) take_landed_updates(allocated);
      block_enables = enables;
      if (swept(allocated, sweep_longest)) block_enables &= ~SweptReads;
      block_open = 1'b1;
      block_first_pc = first_pc;
      block_base = base;
      block_start = (first_pc < base) ? base : first_pc;
      block_cfis.delete();
      after_second_pc = 0;
      block_mispredict = 1'b0;
      block_hit = btb.lookup(block_start, block_way, block_entry) && enabled(EnableBtb);
      for (int unsigned s = 0; s < 2; s++) begin
        base_taken = 1'b0;
        if (slot_used(s) && enabled(EnableBim)) begin
          base_taken = bim.predict(block_base, int'(block_entry.slots[s].offset));
        end
        block_tage[s] = tage.predict(block_start, history, s, base_taken, enabled(EnableTage));
      end
      lpsc_open_block();
      block_ind = indirect.predict(block_start, history, enabled(EnableInd));
      block_ind_right = 1'b0;
      block_count++;
    endfunction

    // Loop and corrector reads beside TAGE's. A TAGE direction is strong when a tagged provider
    // gave it with a saturated counter; the base, an alternate and a disabled TAGE are weak.
    local function void lpsc_open_block();
      int unsigned index[ScTables];
      bit taken[2];
      bit saturated[2];
      foreach (index[t]) index[t] = tage.index_of(block_start, history, t);
      for (int unsigned s = 0; s < 2; s++) begin
        taken[s]  = block_tage[s].taken;
        saturated[s] = block_tage[s].provider != 0 && !block_tage[s].used_alt &&
            (block_tage[s].ctr == TageStrongTaken || block_tage[s].ctr == TageStrongNotTaken);
      end
      lpsc.open_block(block_start, block_base, block_hit, block_entry, start_offset(), index, taken,
                      saturated, block_enables);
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

    // Closed block: its update goes to the tables at once, or waits when the model is timed.
    // Pre-decode reads the image now, as the design's pre-decode did before the commit.
    local function void close_block();
      sq_ref_cfi_t pd[$];
      sq_ref_cfi_t none;
      sq_ref_update_t update;
      block_open = 1'b0;
      none = '{pc: 0, kind: SqCfiNone, offset: 0, executed: 0, taken: 0, target: 0};
      predecode(pd, update.third);
      update.pd_count = pd.size();
      foreach (update.pd[i]) begin
        if (i < pd.size()) update.pd[i] = pd[i];
        else update.pd[i] = none;
      end
      update.committed = block_committed;
      update.start = block_start;
      update.base = block_base;
      update.hit = block_hit;
      update.way = block_way;
      update.entry = block_entry;
      update.mispredict = block_mispredict;
      update.tage = block_tage;
      update.lpsc = lpsc.block();
      update.ind = block_ind;
      update.ind_right = block_ind_right;
      update.last_valid = block_cfis.size() > 0;
      if (update.last_valid) update.last = block_cfis[$];
      else update.last = none;
      if (timed) pending.push_back(update);
      else apply_update(update);
    endfunction

    // Commit-order update of a closed block
    local function void apply_update(sq_ref_update_t update);
      bit slots_differ;
      bit pd_valid;
      bit tage_updated;
      bit tage_trained;
      sq_ref_lpsc_branch_t branches[$];
      int unsigned start = int'((update.start - update.base) >> 1);
      int unsigned used;
      int unsigned slot_count;
      sq_btb_slot_t slot;
      sq_btb_slot_t predicted[2];
      sq_btb_entry_t entry;
      bit btb_kept = !swept(update.committed, sweep_btb);
      bit bim_kept = !swept(update.committed, sweep_bim);
      bit tage_kept = !swept(update.committed, sweep_tage);
      bit ind_kept = !swept(update.committed, sweep_ind);
      bit sc_kept = !swept(update.committed, sweep_sc);

      // Slots the lookup used, in offset order
      used = 0;
      predicted[0] = '0;
      predicted[1] = '0;
      for (int unsigned i = 0; i < 2; i++) begin
        if (slot_used_by(update.hit, update.entry, start, i)) begin
          predicted[used] = update.entry.slots[i];
          used++;
        end
      end
      slots_differ = 1'b0;
      for (int i = 0; i < 2; i++) begin
        pd_valid = i < update.pd_count;
        if (predicted[i].valid != pd_valid) slots_differ = 1'b1;
        else if (pd_valid && (predicted[i].offset != sq_hw_t'(update.pd[i].offset) ||
                              predicted[i].kind != update.pd[i].kind))
          slots_differ = 1'b1;
      end

      // BTB entry from the pre-decode summary
      if (update.pd_count > 0 && (!update.hit || update.mispredict || slots_differ)) begin
        slot_count = 0;
        entry = '0;
        entry.tag = btb.tag_of(update.start);
        entry.cut = update.third;
        for (int unsigned i = 0; i < update.pd_count; i++) begin
          if (sq_ref_is_direct(
                  update.pd[i].kind
              ) && !sq_target_fits(
                  sq_vaddr_t'(update.start), sq_vaddr_t'(update.pd[i].target)
              ))
            continue;
          slot = '0;
          slot.valid = 1'b1;
          slot.offset = sq_hw_t'(update.pd[i].offset);
          slot.kind = update.pd[i].kind;
          if (sq_ref_is_direct(update.pd[i].kind) || update.pd[i].taken) begin
            slot.target =
                sq_target_compress(sq_vaddr_t'(update.start), sq_vaddr_t'(update.pd[i].target));
          end
          entry.slots[slot_count] = slot;
          slot_count++;
        end
        if (slot_count > 0 && btb_kept) begin
          btb.write(update.start, write_way(update), entry);
          btb_write_count++;
        end
      end

      // Directions: the base learns every executed branch, TAGE the slots predicted at its offset
      tage_updated = 1'b0;
      for (int unsigned i = 0; i < update.pd_count; i++) begin
        if (update.pd[i].kind == SqCfiBranch && update.pd[i].executed) begin
          if (bim_kept) bim.train(update.base, update.pd[i].offset, update.pd[i].taken);
          tage_trained = i < 2 && slot_used_by(update.hit, update.entry, start, i) &&
              update.entry.slots[i].offset == sq_hw_t'(update.pd[i].offset);
          if (tage_trained && tage_kept) begin
            tage.update(update.tage[i], i, update.pd[i].taken);
            tage_updated = 1'b1;
          end
          branches.push_back(lpsc.branch(update.base, update.pd[i].offset, update.pd[i].taken,
                                         tage_trained, i, tage_trained && update.tage[i].taken));
        end
      end
      if (tage_updated) tage.count_update();
      lpsc.train(update.lpsc, branches, sc_kept);

      // Indirect targets of a taken Ind or IndCall end
      if (ind_kept && update.last_valid && update.last.taken &&
          (update.last.kind == SqCfiInd || update.last.kind == SqCfiIndCall)) begin
        indirect.update(update.ind, update.last.target, update.ind_right);
      end
    endfunction

    // The BTB write reads the set and takes the way that holds the block's tag, else the hit way,
    // else a victim. A timed block can miss an entry that an older update writes before its own
    // lands, and without the read each such block would take a victim way of its own.
    local function int unsigned write_way(sq_ref_update_t update);
      int unsigned   way;
      sq_btb_entry_t held;
      if (btb.lookup(update.start, way, held)) return way;
      return update.hit ? update.way : btb.victim(update.start);
    endfunction

    // Blocks closed but not yet in the tables
    function int unsigned pending_updates();
      return pending.size();
    endfunction

    virtual function void commit_insn(sq_ref_addr_t pc, int unsigned insn, bit rvc,
                                      sq_ref_addr_t next_pc);
      sq_ref_addr_t length = rvc ? 2 : 4;
      sq_ref_addr_t last_halfword = pc + length - 2;
      sq_ref_addr_t base = packet_base(last_halfword);
      sq_ref_addr_t predicted_target;
      int unsigned offset = int'((last_halfword - base) >> 1);
      int unsigned slot_index;
      bit rvc_bits = (insn & 'h3) != 'h3;
      sq_cfi_e kind;
      bit taken;
      bit predicted_taken = 1'b0;
      bit known;
      sq_btb_slot_t slot;
      sq_ref_cfi_t cfi;

      if (rvc != rvc_bits) $error("sq_ref_model: rvc flag disagrees with insn %08x", insn);
      insn  = rvc ? (insn & 'hffff) : insn;
      kind  = sq_ref_cfi_kind(insn, rvc);
      taken = next_pc != pc + length;
      take_time();
      insn_count++;
      image[pc>>1] = insn[15:0];
      if (!rvc) image[(pc>>1)+1] = insn[31:16];

      // Block boundaries. An injected event starts a block. A third CFI cuts the block after the second, so the block takes the
      // commit cycle of its second CFI, and the rest opens with the cycles of its own first
      // instruction.
      if (start_pending) begin
        start_pending = 1'b0;
        if (block_open) close_block();
      end
      if (block_open && block_cfis.size() == 2 && pc == after_second_pc) begin
        after_second_allocated = allocated_at;
      end
      if (block_open && base != block_base) close_block();
      if (block_open && kind != SqCfiNone && block_cfis.size() == 2) begin
        block_committed = second_committed;
        close_block();
        cut_count++;
        open_block(after_second_pc, base, after_second_allocated);
      end
      if (!block_open) open_block(pc, base, allocated_at);

      // Prediction against the state at block start; an unknown CFI falls through
      known = slot_at(offset, slot, slot_index) && slot.kind == kind;
      if (kind == SqCfiBranch) begin
        predicted_taken = known && lpsc.direction(slot_index);
        if (known && block_tage[slot_index].provider != 0) provider_count++;
        branch_count++;
        branches_at[pc]++;
        if (predicted_taken != taken) begin
          mispredict_count++;
          mispredicts_at[pc]++;
          block_mispredict = 1'b1;
        end
        lpsc.branch_committed(base, offset, taken, known, slot_index);
        history.add(taken);
      end else if (kind == SqCfiInd || kind == SqCfiIndCall) begin
        indirect_count++;
        predicted_target = sq_ref_addr_t'(sq_target_expand(sq_vaddr_t'(block_start), slot.target));
        if (enabled(EnableInd) && block_ind.provider != 0) predicted_target = block_ind.target;
        block_ind_right = known && predicted_target == next_pc;
        if (!block_ind_right) begin
          indirect_mispredict_count++;
          block_mispredict = 1'b1;
        end
      end else if (kind == SqCfiRet || kind == SqCfiRetCall) begin
        return_count++;
        predicted_target = sq_ref_addr_t'(sq_target_expand(sq_vaddr_t'(block_start), slot.target));
        if (enabled(EnableRas) && ras.top_valid()) predicted_target = ras.top();
        if (!known || predicted_target != next_pc) begin
          return_mispredict_count++;
          block_mispredict = 1'b1;
        end
      end

      // Return stack on the committed path: the action of the block's taken end
      if (kind != SqCfiNone && taken)
        ras.apply(sq_ras_op(kind), base + sq_ref_addr_t'(2 * (offset + 1)));

      if (kind != SqCfiNone) begin
        cfi.pc = pc;
        cfi.kind = kind;
        cfi.offset = offset;
        cfi.executed = 1'b1;
        cfi.taken = taken;
        cfi.target = next_pc;
        block_cfis.push_back(cfi);
        if (block_cfis.size() == 2) begin
          after_second_pc = pc + length;
          second_committed = committed_at;
        end
      end

      // Block end: taken CFI, any other change of flow, or the packet end. A timed block also ends
      // at its own predicted-taken branch, so that after a wrong prediction the next block starts
      // at the correct target, as the back end's redirect starts the design's.
      block_committed = committed_at;
      if (taken || offset == halfwords - 1 || (timed && predicted_taken)) close_block();
    endfunction
  endclass

  // Counter update of a gshare that waits for its table write
  typedef struct {
    longint unsigned committed;
    int unsigned index;
    bit taken;
  } sq_gshare_update_t;

  // Classic gshare with as many two-bit counters as fit in the design's conditional predictor
  // storage, rounded down to a power of two. It predicts every conditional branch (no BTB) and
  // starts weakly not-taken. It updates at once, or when timed, with the same rule as the
  // reference model. A timed gshare forms blocks by the same rule from its own predictions, since
  // it stands for a gshare in this pipeline, and has the same reset sweep as the design's longest.
  // The history holds every older branch.
  class sq_gshare_model extends sq_ref_predictor;
    local int unsigned index_bits;
    local int unsigned counter_count;
    local longint unsigned history;
    local bit [1:0] counters[];
    local sq_gshare_update_t pending[$];
    local int unsigned fetch_bytes;
    local int unsigned sweep_length;

    // Open block of a timed gshare, with the updates that wait for its last commit
    local bit block_open;
    local sq_ref_addr_t block_base;
    local longint unsigned block_allocated;
    local longint unsigned block_committed;
    local int unsigned block_cfis;
    local sq_ref_addr_t after_second_pc;
    local longint unsigned second_committed;
    local longint unsigned after_second_allocated;
    local sq_gshare_update_t block_updates[$];

    function new(bit small_build, int unsigned storage_bits = 0);
      sq_cfg_t cfg;
      super.new();
      cfg = sq_ref_cfg(small_build);
      if (storage_bits == 0) storage_bits = sq_ref_direction_bits(small_build);
      index_bits = 0;
      while ((2 << index_bits) <= storage_bits / 2) index_bits++;
      counter_count = 1 << index_bits;
      counters = new[counter_count];
      foreach (counters[i]) counters[i] = 2'd1;
      history = 0;
      fetch_bytes = cfg.FetchBytes;
      sweep_length = cfg.BtbSets;
      if (cfg.TageRows > sweep_length) sweep_length = cfg.TageRows;
      if (cfg.BimRows > sweep_length) sweep_length = cfg.BimRows;
      sweep_length = sweep_length / cfg.PredBanks;
      block_open = 1'b0;
      block_cfis = 0;
    endfunction

    function int unsigned history_bits();
      return index_bits;
    endfunction

    function int unsigned storage();
      return 2 * counter_count;
    endfunction

    local function void open_block(sq_ref_addr_t base, longint unsigned allocated);
      sq_gshare_update_t update;
      block_open = 1'b1;
      block_base = base;
      block_allocated = allocated;
      block_cfis = 0;
      while (pending.size() > 0 && landed(pending[0].committed, allocated)) begin
        update = pending.pop_front();
        train(update.index, update.taken);
      end
    endfunction

    // The updates of a closed block wait for the commit of its last instruction
    local function void close_block(longint unsigned committed);
      sq_gshare_update_t update;
      block_open = 1'b0;
      while (block_updates.size() > 0) begin
        update = block_updates.pop_front();
        update.committed = committed;
        if (!swept(committed, sweep_length)) pending.push_back(update);
      end
    endfunction

    virtual function void commit_insn(sq_ref_addr_t pc, int unsigned insn, bit rvc,
                                      sq_ref_addr_t next_pc);
      sq_ref_addr_t length = rvc ? 2 : 4;
      sq_ref_addr_t last_halfword = pc + length - 2;
      sq_ref_addr_t base = last_halfword & ~(sq_ref_addr_t'(fetch_bytes) - 1);
      bit taken = next_pc != pc + length;
      bit predicted_taken = 1'b0;
      sq_cfi_e kind = sq_ref_cfi_kind(rvc ? (insn & 'hffff) : insn, rvc);
      int unsigned index;
      sq_gshare_update_t update;
      take_time();
      insn_count++;

      // Blocks by the reference model's rule, when timed
      if (timed) begin
        if (start_pending && block_open) close_block(block_committed);
        start_pending = 1'b0;
        if (block_open && block_cfis == 2 && pc == after_second_pc) begin
          after_second_allocated = allocated_at;
        end
        if (block_open && base != block_base) close_block(block_committed);
        if (block_open && kind != SqCfiNone && block_cfis == 2) begin
          close_block(second_committed);
          open_block(base, after_second_allocated);
        end
        if (!block_open) open_block(base, allocated_at);
      end

      if (kind == SqCfiBranch) begin
        branch_count++;
        index = int'(((pc >> 1) ^ history) % sq_ref_addr_t'(counter_count));
        if (!timed || !swept(block_allocated, sweep_length)) predicted_taken = counters[index][1];
        if (predicted_taken != taken) mispredict_count++;
        if (timed) begin
          update.committed = 0;
          update.index = index;
          update.taken = taken;
          block_updates.push_back(update);
        end else begin
          train(index, taken);
        end
        history = ((history << 1) | longint'(taken)) % sq_ref_addr_t'(counter_count);
      end
      if (!timed) return;

      if (kind != SqCfiNone) begin
        block_cfis++;
        if (block_cfis == 2) begin
          after_second_pc = pc + length;
          second_committed = committed_at;
        end
      end
      block_committed = committed_at;
      if (taken || predicted_taken || ((last_halfword - base) >> 1) == fetch_bytes / 2 - 1)
        close_block(committed_at);
    endfunction

    function int unsigned pending_updates();
      return pending.size() + block_updates.size();
    endfunction

    local function void train(int unsigned index, bit taken);
      if (taken && counters[index] != 2'd3) counters[index]++;
      if (!taken && counters[index] != 2'd0) counters[index]--;
    endfunction
  endclass

endpackage
