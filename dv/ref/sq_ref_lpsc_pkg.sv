// Loop predictor and statistical corrector of the reference model
package sq_ref_lpsc_pkg;
  import sq_pkg::*;

  localparam int unsigned EnableSc = 8;
  localparam int unsigned EnableLoop = 9;

  localparam int unsigned LoopConfMax = (1 << LoopConfBits) - 1;
  localparam int unsigned LoopAgeMax = (1 << LoopAgeBits) - 1;
  localparam int unsigned LoopCountMax = (1 << LoopCountBits) - 1;
  localparam int unsigned LoopUsefulBits = 4;
  localparam int LoopUsefulMin = -(1 << (LoopUsefulBits - 1));
  localparam int LoopUsefulMax = (1 << (LoopUsefulBits - 1)) - 1;
  localparam int LoopUsefulReset = -1;
  localparam int ScCtrMin = -(1 << (ScCtrBits - 1));
  localparam int ScCtrMax = (1 << (ScCtrBits - 1)) - 1;
  localparam int ScTcMin = -(1 << (ScTcBits - 1));
  localparam int ScTcMax = (1 << (ScTcBits - 1)) - 1;
  localparam int ScThresholdReset = 24;
  localparam int ScThresholdMin = 1;
  localparam int ScThresholdMax = (1 << ScThresholdBits) - 1;

  localparam int TageStrongTaken = 3;
  localparam int TageStrongNotTaken = -4;

  function automatic sq_cfg_t sq_ref_lpsc_cfg(bit small_build);
    return small_build ? SqSmallCfg : SqLargeCfg;
  endfunction

  // XOR of the width-bit chunks of a value
  function automatic int unsigned sq_ref_lpsc_fold(longint unsigned value, int unsigned width);
    longint unsigned mask = (64'h1 << width) - 1;
    longint unsigned result = 0;
    while (value != 0) begin
      result ^= value & mask;
      value >>= width;
    end
    return int'(result);
  endfunction

  function automatic int sq_ref_lpsc_saturate(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Bits of one loop entry: valid, tag, offset, dir, trip, committed, spec, conf, age, in_sync,
  // exit_seen, mark with its wrap bit, mark_live, since
  function automatic int unsigned sq_ref_loop_entry_bits(bit small_build);
    sq_cfg_t cfg = sq_ref_lpsc_cfg(small_build);
    int unsigned offset_bits = $clog2(cfg.FetchBytes / 2);
    return 1 + LoopTagBits + offset_bits + 1 + 3 * LoopCountBits + LoopConfBits + LoopAgeBits +
        1 + 1 + (FtqIdxBits + 1) + 1 + $clog2(cfg.FtqEntries);
  endfunction

  function automatic int unsigned sq_ref_loop_bits(bit small_build);
    return sq_ref_lpsc_cfg(small_build).LoopEntries * sq_ref_loop_entry_bits(small_build);
  endfunction

  // Bias table and three history tables, each of four banks of rows of four counters
  function automatic int unsigned sq_ref_sc_bits(bit small_build);
    return (1 + ScTables) * 4 * sq_ref_lpsc_cfg(small_build).ScRows * 4 * ScCtrBits;
  endfunction

  // Conditional branch of a committed block, as its commit update sees it. TAGE's direction is not
  // taken for a branch that no slot was predicted at.
  typedef struct {
    int unsigned tag;
    int unsigned offset;
    bit taken;
    bit tage_trained;
    int unsigned slot;
    bit tage_taken;
  } sq_ref_lpsc_branch_t;

  // Corrector read of one slot
  typedef struct {
    bit read;
    bit tage_taken;
    bit invert;
    int sum;
    int unsigned bias;
    int unsigned history[ScTables];
  } sq_ref_sc_slot_t;

  // Loop entry bound to a block, and its prediction. A confident entry's prediction is there
  // (avail); it is used while the loop predictor is enabled and the usefulness counter is at
  // least 0. other_dir is the direction that TAGE and the corrector gave the slot.
  typedef struct {
    bit hit;
    int unsigned entry;
    int unsigned slot;
    int unsigned offset;
    bit confident;
    bit avail;
    bit used;
    bit dir;
    bit other_dir;
    bit exit;
    int unsigned count;
  } sq_ref_loop_meta_t;

  // What the commit update of a block needs from both predictors
  typedef struct {
    sq_ref_loop_meta_t loop;
    sq_ref_sc_slot_t sc[2];
  } sq_ref_lpsc_meta_t;

  typedef struct {
    bit valid;
    int unsigned tag;
    int unsigned offset;
    bit dir;
    int unsigned trip;
    int unsigned committed;
    int unsigned conf;
    int unsigned age;
  } sq_ref_loop_entry_t;

  // Loop table without sync state. A confident entry predicts with the count of the committed
  // stream, which is what an in-sync entry of the design holds, so that every prediction that the
  // design loses to an entry out of sync counts against the design.
  class sq_ref_loop;
    local int unsigned packet_shift;
    sq_ref_loop_entry_t entries[];

    // Continuing run of each branch key: its last outcome and how many times in a row it came
    local bit run_outcome[int unsigned];
    local int unsigned run_length[int unsigned];

    longint unsigned allocations;
    longint unsigned frees;

    // Usefulness counter against TAGE and the corrector
    int useful;

    function new(bit small_build);
      sq_cfg_t cfg = sq_ref_lpsc_cfg(small_build);
      packet_shift = $clog2(cfg.FetchBytes);
      entries = new[cfg.LoopEntries];
      foreach (entries[i]) entries[i] = '{default: 0};
      allocations = 0;
      frees = 0;
      useful = LoopUsefulReset;
    endfunction

    // fold_12 of the packet address bits from 47 down to the packet offset
    function int unsigned tag_of(longint unsigned packet);
      longint unsigned address = (packet & ((64'h1 << 48) - 1)) >> packet_shift;
      return sq_ref_lpsc_fold(address, LoopTagBits);
    endfunction

    local static function int unsigned key_of(int unsigned tag, int unsigned offset);
      return (tag << 8) | offset;
    endfunction

    // Continuing outcomes since the branch's last exit, over every committed block
    function int unsigned count_of(int unsigned entry_index);
      int unsigned key = key_of(entries[entry_index].tag, entries[entry_index].offset);
      if (!run_outcome.exists(key) || run_outcome[key] != entries[entry_index].dir) return 0;
      return run_length[key];
    endfunction

    // Every committed conditional branch, at once, so the count never waits for a table update
    function void observe(int unsigned tag, int unsigned offset, bit taken);
      int unsigned key = key_of(tag, offset);
      if (run_outcome.exists(key) && run_outcome[key] == taken) begin
        if (run_length[key] < LoopCountMax) run_length[key]++;
      end else begin
        run_outcome[key] = taken;
        run_length[key]  = 1;
      end
    endfunction

    local function int find(int unsigned tag, int unsigned offset);
      foreach (entries[i]) begin
        if (entries[i].valid && entries[i].tag == tag && entries[i].offset == offset) return i;
      end
      return -1;
    endfunction

    // Entries bound to the block's conditional slots at or after its start. Slot 0's entry leads
    // when it is confident, else slot 1's when that one is; with neither confident slot 0's
    // entry is kept, which predicts nothing.
    function sq_ref_loop_meta_t predict(longint unsigned base, bit hit, sq_btb_entry_t btb_entry,
                                        int unsigned start, bit enabled);
      sq_ref_loop_meta_t meta;
      int unsigned tag = tag_of(base);
      int found;
      int bound[2];
      int lead;
      meta = '{default: 0};
      if (!hit) return meta;
      for (int unsigned s = 0; s < 2; s++) begin
        bound[s] = -1;
        if (!btb_entry.slots[s].valid || btb_entry.slots[s].kind != SqCfiBranch) continue;
        if (int'(btb_entry.slots[s].offset) < int'(start)) continue;
        bound[s] = find(tag, int'(btb_entry.slots[s].offset));
      end

      lead = (bound[0] >= 0) ? 0 : 1;
      if (bound[1] >= 0 && entries[bound[1]].conf == LoopConfMax &&
          (bound[0] < 0 || entries[bound[0]].conf != LoopConfMax))
        lead = 1;
      found = bound[lead];
      if (found < 0) return meta;

      meta.hit = 1'b1;
      meta.entry = found;
      meta.slot = lead;
      meta.offset = entries[found].offset;
      meta.confident = entries[found].conf == LoopConfMax;
      meta.avail = meta.confident;
      meta.count = count_of(found);
      meta.exit = meta.count == entries[found].trip;
      meta.dir = meta.exit ? !entries[found].dir : entries[found].dir;
      meta.used = meta.avail && enabled && useful >= 0;
      return meta;
    endfunction

    local function void free(int unsigned entry_index);
      entries[entry_index].valid = 1'b0;
      entries[entry_index].age = 0;
      frees++;
    endfunction

    // Commit update of one block: the usefulness counter, training of every matching entry, then
    // at most one allocation
    function void train(sq_ref_loop_meta_t meta, input sq_ref_lpsc_branch_t branches[$]);
      bit trained[] = new[entries.size()];
      bit held[] = new[branches.size()];
      int found;
      int victim;
      bit any_free;
      sq_ref_lpsc_branch_t branch;

      // Allocation looks at the table as the block found it
      foreach (branches[b]) held[b] = find(branches[b].tag, branches[b].offset) >= 0;

      // The counter moves on the bound slot's outcome, whatever became of its entry since
      foreach (branches[b]) begin
        if (!meta.avail || branches[b].offset != meta.offset || meta.dir == meta.other_dir)
          continue;
        useful = sq_ref_lpsc_saturate(useful + (meta.dir == branches[b].taken ? 1 : -1),
                                      LoopUsefulMin, LoopUsefulMax);
      end

      foreach (branches[b]) begin
        branch = branches[b];
        found  = find(branch.tag, branch.offset);
        if (found < 0) continue;
        trained[found] = 1'b1;
        if (branch.taken == entries[found].dir) begin
          if (entries[found].committed == LoopCountMax) free(found);
          else entries[found].committed++;
        end else if (entries[found].committed == 0) begin
          free(found);
        end else begin
          if (entries[found].committed == entries[found].trip) begin
            if (entries[found].conf < LoopConfMax) entries[found].conf++;
          end else begin
            entries[found].trip = entries[found].committed;
            entries[found].conf = 0;
          end
          entries[found].committed = 0;
        end

        // A prediction that was there: right while TAGE and the corrector were wrong ages the
        // entry up, wrong clears conf. An entry that this training freed no longer holds the
        // branch, and its age must stay 0 for the next allocation.
        if (meta.avail && meta.entry == found && meta.offset == branch.offset &&
            entries[found].valid) begin
          if (meta.dir != branch.taken) begin
            entries[found].conf = 0;
          end else if (meta.other_dir != branch.taken) begin
            if (entries[found].age < LoopAgeMax) entries[found].age++;
          end
        end
      end

      foreach (branches[b]) begin
        branch = branches[b];
        if (held[b] || branch.tage_taken == branch.taken) continue;

        // Ages fall only when no entry has age 0. An entry of age 0 that this block trained
        // cannot be taken, and then nothing happens.
        victim = -1;
        any_free = 1'b0;
        foreach (entries[i]) begin
          if (entries[i].age != 0) continue;
          any_free = 1'b1;
          if (trained[i]) continue;
          victim = i;
          break;
        end
        if (!any_free) begin
          foreach (entries[i]) entries[i].age--;
        end else if (victim >= 0) begin
          entries[victim] = '{
              valid: 1'b1,
              tag: branch.tag,
              offset: branch.offset,
              dir: !branch.taken,
              trip: 0,
              committed: 0,
              conf: 0,
              age: LoopAgeMax
          };
          allocations++;
        end
        break;
      end
    endfunction
  endclass

  // Statistical corrector: a bias table by block address, slot and TAGE direction, and three
  // tables on the indices of the three shortest TAGE tables
  class sq_ref_sc;
    local int unsigned row_bits;
    local int bias[];
    local int history_counters[ScTables][];
    int threshold;
    int threshold_counter;

    function new(bit small_build);
      sq_cfg_t cfg = sq_ref_lpsc_cfg(small_build);
      row_bits = $clog2(cfg.ScRows);
      bias = new[(1 << (row_bits + 2)) * 4];
      foreach (bias[i]) bias[i] = 0;
      foreach (history_counters[t]) begin
        history_counters[t] = new[(1 << (row_bits + 2)) * 4];
        foreach (history_counters[t, i]) history_counters[t][i] = 0;
      end
      threshold = ScThresholdReset;
      threshold_counter = 0;
    endfunction

    local static function int vote(int counter);
      return 2 * counter + 1;
    endfunction

    local static function int magnitude(int value);
      return (value < 0) ? -value : value;
    endfunction

    // Bank and row from the low bits, the half from the XOR of the bits above them
    local function int unsigned history_index(int unsigned tage_index, int unsigned slot);
      int unsigned low = tage_index & ((1 << (row_bits + 2)) - 1);
      int unsigned half = $countones(tage_index >> (row_bits + 2)) & 1;
      return (low * 2 + slot) * 2 + half;
    endfunction

    // TAGE's direction of the slot, whether it is strong, and the indices of TAGE's tables
    function sq_ref_sc_slot_t predict(longint unsigned pc, int unsigned tage_index[ScTables],
                                      int unsigned slot, bit tage_taken, bit tage_strong,
                                      bit enabled);
      sq_ref_sc_slot_t meta;
      int unsigned x;
      int unsigned bias_row;
      int history_sum = 0;
      int threshold_used;
      bit corrector_taken;
      meta.read = enabled;
      meta.tage_taken = tage_taken;
      meta.invert = 1'b0;
      meta.sum = 0;
      meta.bias = 0;
      foreach (meta.history[t]) meta.history[t] = 0;
      if (!enabled) return meta;

      x = sq_ref_lpsc_fold((pc >> 1) & ((64'h1 << 47) - 1), row_bits + 2);
      bias_row = x * 2 + slot;
      meta.bias = bias_row * 2 + int'(tage_taken);
      for (int unsigned t = 0; t < ScTables; t++) begin
        meta.history[t] = history_index(tage_index[t], slot);
        history_sum += vote(history_counters[t][meta.history[t]]);
      end
      meta.sum = vote(bias[meta.bias]) + history_sum;

      threshold_used = tage_strong ? 2 * threshold : threshold;
      corrector_taken = meta.sum >= 0;
      meta.invert = corrector_taken != tage_taken && magnitude(meta.sum) >= threshold_used;
      return meta;
    endfunction

    function bit direction(sq_ref_sc_slot_t meta);
      return meta.tage_taken ^ meta.invert;
    endfunction

    function void train(sq_ref_sc_slot_t meta, bit taken);
      bit corrector_taken = meta.sum >= 0;
      bit below = magnitude(meta.sum) < threshold;
      int step = taken ? 1 : -1;
      if (!meta.read) return;

      if (corrector_taken != taken || below) begin
        bias[meta.bias] = sq_ref_lpsc_saturate(bias[meta.bias] + step, ScCtrMin, ScCtrMax);
        for (int unsigned t = 0; t < ScTables; t++) begin
          history_counters[t][meta.history[t]] =
              sq_ref_lpsc_saturate(history_counters[t][meta.history[t]] + step, ScCtrMin, ScCtrMax);
        end
      end

      // Threshold adaptation on disagreements with TAGE
      if (corrector_taken == meta.tage_taken) return;
      if (corrector_taken != taken) threshold_counter++;
      else if (below) threshold_counter--;
      if (threshold_counter == ScTcMax) begin
        if (threshold < ScThresholdMax) threshold++;
        threshold_counter = 0;
      end else if (threshold_counter == ScTcMin) begin
        if (threshold > ScThresholdMin) threshold--;
        threshold_counter = 0;
      end
    endfunction
  endclass

  // Both predictors as the reference model uses them: read when a block opens, the final direction
  // of a branch, the committed-stream count at once and the table training with the other arrays
  class sq_ref_lpsc;
    sq_ref_loop loop;
    sq_ref_sc sc;
    local sq_ref_lpsc_meta_t block_meta;

    // Decisions on committed conditional branches
    longint unsigned loop_right;
    longint unsigned loop_wrong;
    longint unsigned loop_exit_right;
    longint unsigned sc_invert_right;
    longint unsigned sc_invert_wrong;

    // Blocks whose loop prediction the usefulness counter held back
    longint unsigned loop_held;

    function new(bit small_build);
      loop = new(small_build);
      sc = new(small_build);
      block_meta.loop = '{default: 0};
      loop_right = 0;
      loop_wrong = 0;
      loop_exit_right = 0;
      loop_held = 0;
      sc_invert_right = 0;
      sc_invert_wrong = 0;
    endfunction

    // TAGE's directions and strength per slot, and the indices of its three shortest tables
    function void open_block(longint unsigned start, longint unsigned base, bit hit,
                             sq_btb_entry_t btb_entry, int unsigned start_offset,
                             int unsigned tage_index[ScTables], bit tage_taken[2],
                             bit tage_strong[2], int unsigned enables);
      for (int unsigned s = 0; s < 2; s++) begin
        block_meta.sc[s] = sc.predict(start, tage_index, s, tage_taken[s], tage_strong[s],
                                      enables[EnableSc]);
      end
      block_meta.loop = loop.predict(base, hit, btb_entry, start_offset, enables[EnableLoop]);
      block_meta.loop.other_dir = sc.direction(block_meta.sc[block_meta.loop.slot]);
      if (block_meta.loop.avail && !block_meta.loop.used && enables[EnableLoop]) loop_held++;
    endfunction

    // Final direction of a conditional branch on a known slot
    function bit direction(int unsigned slot);
      if (block_meta.loop.used && block_meta.loop.slot == slot) return block_meta.loop.dir;
      return sc.direction(block_meta.sc[slot]);
    endfunction

    // A committed conditional branch: the decision counts, and the count at once
    function void branch_committed(longint unsigned base, int unsigned offset, bit taken, bit known,
                                   int unsigned slot);
      if (known && block_meta.loop.used && block_meta.loop.slot == slot) begin
        if (block_meta.loop.dir == taken) loop_right++;
        else loop_wrong++;
        if (block_meta.loop.exit && block_meta.loop.dir == taken) loop_exit_right++;
      end
      if (known && block_meta.sc[slot].invert) begin
        if (sc.direction(block_meta.sc[slot]) == taken) sc_invert_right++;
        else sc_invert_wrong++;
      end
      loop.observe(loop.tag_of(base), offset, taken);
    endfunction

    function sq_ref_lpsc_meta_t block();
      return block_meta;
    endfunction

    function sq_ref_lpsc_branch_t branch(longint unsigned base, int unsigned offset, bit taken,
                                         bit tage_trained, int unsigned slot, bit tage_taken);
      sq_ref_lpsc_branch_t described;
      described.tag = loop.tag_of(base);
      described.offset = offset;
      described.taken = taken;
      described.tage_trained = tage_trained;
      described.slot = slot;
      described.tage_taken = tage_taken;
      return described;
    endfunction

    // Corrector training of the slots that TAGE trains, slot 0 first, then the loop table. The
    // corrector drops its part while its sweep runs.
    function void train(sq_ref_lpsc_meta_t meta, input sq_ref_lpsc_branch_t branches[$],
                        input bit sc_kept = 1'b1);
      foreach (branches[b]) begin
        if (branches[b].tage_trained && sc_kept)
          sc.train(meta.sc[branches[b].slot], branches[b].taken);
      end
      loop.train(meta.loop, branches);
    endfunction
  endclass

endpackage
