// Reference model of the loop predictor for its unit testbench
package tb_loop_pkg;
  import sq_pkg::*;

  localparam int unsigned CountMax = (1 << LoopCountBits) - 1;
  localparam int unsigned ConfMax = (1 << LoopConfBits) - 1;
  localparam int unsigned AgeMax = (1 << LoopAgeBits) - 1;
  localparam int UsefulMin = -8;
  localparam int UsefulMax = 7;
  localparam int UsefulReset = -1;

  typedef struct {
    bit valid;
    int unsigned tag;
    int unsigned offset;
    bit dir;
    int unsigned trip;
    int unsigned committed;
    int unsigned spec;
    int unsigned conf;
    int unsigned age;
    bit in_sync;
    bit exit_seen;
    sq_ftq_ptr_t mark;
    bit mark_live;
  } entry_t;

  // Values of one halfword as the S1 lookup forms them
  typedef struct {
    bit hit;
    int unsigned entry;
    bit confident;
    bit predicts;
    bit dir;
  } halfword_t;

  // Inputs of one cycle
  typedef struct {
    bit enable;
    bit lookup_valid;
    sq_vaddr_t lookup_pc;
    bit stage;
    bit s2_valid;
    sq_pred_t s2_pred;
    bit advance_valid;
    sq_ftq_ptr_t s2_ptr;
    bit restore_valid;
    sq_ftq_ptr_t restore_ptr;
    sq_vaddr_t restore_pc;
    sq_loop_meta_t restore_meta;
    sq_hw_t restore_end;
    bit restore_taken;
    bit restore_empty;
    bit retire_valid;
    sq_ftq_ptr_t retire_ptr;
    sq_pred_update_t update;
    sq_ftq_ptr_t youngest;
  } loop_in_t;

  typedef struct {
    logic [1:0] use_slot;
    logic [1:0] dir;
    sq_loop_meta_t meta;
  } lookup_out_t;

  typedef struct {
    logic [1:0] right;
    logic [1:0] wrong;
    logic [1:0] lost;
    int unsigned desync;
  } perf_out_t;

  // Event counts that the testbench requires to be reached
  typedef enum int {
    EvLookupHit,
    EvUsed,
    EvUsedExit,
    EvAdvanceSync,
    EvAdvanceOutOfSync,
    EvAdvanceBeforeMarker,
    EvAdvanceAcrossWrap,
    EvRestoreContinue,
    EvRestoreExit,
    EvRestoreNotReached,
    EvRestoreEmpty,
    EvRestoreRecent,
    EvRestoreTwo,
    EvRestoreOutOfSyncRecord,
    EvRestoreAddress,
    EvRestoreAddressNoHit,
    EvRestoreOwnUnrecorded,
    EvRepair,
    EvDesync,
    EvResync,
    EvResyncAfterExit,
    EvResyncWithAdvance,
    EvAllocate,
    EvAllocateInSync,
    EvAllocateOverAdvance,
    EvAging,
    EvAgingTrained,
    EvFreeExit,
    EvFreeOverflow,
    EvConfident,
    EvAgeRise,
    EvRight,
    EvWrong,
    EvLost,
    EvAdvanceSlot1,
    EvAdvanceTwo,
    EvRecordRecent,
    EvRecordTwoConfident,
    EvLeadSlot1,
    EvSlot1Yields,
    EvChargeStale,
    EvHeld,
    EvUsefulUp,
    EvUsefulDown,
    EvCount
  } event_e;

  function automatic string meta_text(sq_loop_meta_t meta);
    return $sformatf(
        "hit %b entry %0d %0d slot %b conf %b avail %b used %b dir %b other %b cp0 %b/%0d/%0d/%b/%b cp1 %b/%0d/%0d/%b/%b",
        meta.hit, meta.entry[0], meta.entry[1], meta.slot, meta.confident, meta.avail, meta.used,
        meta.dir, meta.other_dir, meta.cp[0].valid, meta.cp[0].entry, meta.cp[0].spec,
        meta.cp[0].in_sync, meta.cp[0].exit_seen, meta.cp[1].valid, meta.cp[1].entry,
        meta.cp[1].spec, meta.cp[1].in_sync, meta.cp[1].exit_seen);
  endfunction

  class loop_model;
    int unsigned entries;
    int unsigned packet_bits;
    int unsigned packet_hw;
    entry_t state[MaxLoopEntries];
    int unsigned events[EvCount];

    // Usefulness counter, and the two most recently advanced entries (-1 when not valid)
    int useful;
    int recent[2];

    // Halfword values of this cycle's S1 lookup, and those registered for S2
    halfword_t s1_view[16];
    bit s1_enable;
    bit s1_useful;
    int unsigned s1_start;
    bit view_valid;
    halfword_t view[16];
    bit view_enable;
    bit view_useful;
    int unsigned view_start;

    // Entries bound by this cycle's S2 block per slot, and their offsets
    int bound[2];
    int unsigned bound_offset[2];
    int lead_slot;

    // The cycle's S2 advance as the start of the cycle decides it, leading slot first
    int advance_count;
    int advance_entry[2];
    bit advance_continues[2];
    int unsigned advance_spec[2];

    function new(bit small_build);
      sq_cfg_t cfg;
      cfg = small_build ? SqSmallCfg : SqLargeCfg;
      entries = cfg.LoopEntries;
      packet_bits = $clog2(cfg.FetchBytes);
      packet_hw = cfg.FetchBytes / 2;
      foreach (events[i]) events[i] = 0;
      reset();
    endfunction

    function void reset();
      foreach (state[i]) begin
        state[i] = '{default: 0};
        state[i].mark = '0;
      end
      bound = '{-1, -1};
      bound_offset = '{0, 0};
      lead_slot = 0;
      advance_count = 0;
      useful = UsefulReset;
      recent = '{-1, -1};
      view_valid = 1'b0;
      foreach (view[h]) view[h] = '{default: 0};
      foreach (s1_view[h]) s1_view[h] = '{default: 0};
      s1_enable = 1'b0;
      s1_useful = 1'b0;
      s1_start = 0;
      view_enable = 1'b0;
      view_useful = 1'b0;
      view_start = 0;
    endfunction

    function int unsigned tag_of(sq_vaddr_t pc);
      logic [VaddrBits-1:0] packet;
      logic [LoopTagBits-1:0] tag;
      packet = pc >> packet_bits;
      tag = '0;
      for (int i = 0; i < VaddrBits; i += LoopTagBits) tag ^= LoopTagBits'(packet >> i);
      return int'(tag);
    endfunction

    function int unsigned start_of(sq_vaddr_t pc);
      return int'((pc >> 1) & (packet_hw - 1));
    endfunction

    static function bit younger(sq_ftq_ptr_t x, sq_ftq_ptr_t y);
      return (x.phase == y.phase) ? (x.idx > y.idx) : (x.idx < y.idx);
    endfunction

    static function bit at_or_younger(sq_ftq_ptr_t x, sq_ftq_ptr_t y);
      return x == y || younger(x, y);
    endfunction

    static function int unsigned add_one(int unsigned count);
      return (count == CountMax) ? CountMax : count + 1;
    endfunction

    function int find(int unsigned tag, int unsigned offset);
      for (int e = 0; e < entries; e++)
        if (state[e].valid && state[e].tag == tag && state[e].offset == offset) return e;
      return -1;
    endfunction

    function bit confident(int e);
      return e >= 0 && state[e].conf == ConfMax;
    endfunction

    static function bit predicted_dir(entry_t entry);
      return (entry.spec != entry.trip) ? entry.dir : !entry.dir;
    endfunction

    // First two distinct entries of up to four candidates (-1 for none), confident ones first,
    // each group in order, with the confidence that the table holds when called
    function void pick_two(int candidates[4], output int picked[2], output int count);
      int distinct[4];
      int unique_count;
      unique_count = 0;
      foreach (candidates[i]) begin
        bit seen;
        seen = candidates[i] < 0;
        for (int k = 0; k < unique_count; k++) if (distinct[k] == candidates[i]) seen = 1'b1;
        if (!seen) begin
          distinct[unique_count] = candidates[i];
          unique_count++;
        end
      end
      picked = '{-1, -1};
      count = 0;
      for (int i = 0; i < unique_count; i++)
        if (count < 2 && confident(distinct[i])) begin
          picked[count] = distinct[i];
          count++;
        end
      for (int i = 0; i < unique_count; i++)
        if (count < 2 && !confident(distinct[i])) begin
          picked[count] = distinct[i];
          count++;
        end
    endfunction

    // S1 halfword values of a packet from the table at the start of the cycle, with the cycle's
    // planned S2 advance and nothing of its restore or retirement
    function void form_view(sq_vaddr_t pc, bit enable);
      int unsigned tag;
      tag = tag_of(pc);
      s1_start = start_of(pc);
      s1_enable = enable;
      s1_useful = useful >= 0;
      foreach (s1_view[h]) s1_view[h] = '{default: 0};
      for (int e = 0; e < entries; e++) begin
        int unsigned h;
        int unsigned spec;
        if (!state[e].valid || state[e].tag != tag || state[e].offset < s1_start) continue;
        h = state[e].offset;
        spec = state[e].spec;
        for (int k = 0; k < advance_count; k++) if (advance_entry[k] == e) spec = advance_spec[k];
        s1_view[h].hit = 1'b1;
        s1_view[h].entry = e;
        s1_view[h].confident = state[e].conf == ConfMax;
        s1_view[h].predicts = s1_view[h].confident && state[e].in_sync;
        s1_view[h].dir = (spec != state[e].trip) ? state[e].dir : !state[e].dir;
      end
    endfunction

    // S1 outputs of the cycle's lookup
    function bit s1_use(int h);
      return h >= int'(s1_start) && s1_view[h].predicts && s1_enable && s1_useful;
    endfunction

    // S2 binding from the registered halfword values and the block's final prediction slots, and
    // the checkpoint of the entries as they are before the block
    function lookup_out_t bind_s2(loop_in_t in, bit count);
      lookup_out_t out;
      int candidates[4];
      int picked[2];
      int picked_count;
      halfword_t value[2];

      out.use_slot = '0;
      out.dir = '0;
      out.meta = '0;
      bound = '{-1, -1};
      lead_slot = 0;
      if (!in.s2_valid || !view_valid) return out;
      for (int s = 0; s < 2; s++) begin
        sq_br_slot_t slot;
        value[s] = '{default: 0};
        slot = in.s2_pred.slots[s];
        if (!slot.valid || slot.kind != SqCfiBranch || int'(slot.offset) < int'(view_start)) continue;
        value[s] = view[slot.offset];
        if (!value[s].hit) continue;
        bound[s] = value[s].entry;
        bound_offset[s] = slot.offset;
        out.meta.hit[s] = 1'b1;
        out.meta.entry[s] = LoopEntryBits'(value[s].entry);
      end

      // Use per slot; slot 1 yields to a confident entry on slot 0
      for (int s = 0; s < 2; s++) begin
        out.use_slot[s] = bound[s] >= 0 && value[s].predicts && view_enable && view_useful;
        out.dir[s] = value[s].dir;
      end
      if (bound[0] >= 0 && value[0].confident) begin
        if (count && out.use_slot[1]) events[EvSlot1Yields]++;
        out.use_slot[1] = 1'b0;
      end

      lead_slot = (bound[1] >= 0 && value[1].confident && !(bound[0] >= 0 && value[0].confident)) ? 1 : 0;
      if (bound[lead_slot] >= 0) begin
        out.meta.slot = lead_slot[0];
        out.meta.confident = value[lead_slot].confident;
        out.meta.avail = value[lead_slot].predicts;
        out.meta.used = out.use_slot[lead_slot];
        out.meta.dir = value[lead_slot].dir;
        if (count) begin
          events[EvLookupHit]++;
          if (lead_slot == 1 && bound[0] >= 0) events[EvLeadSlot1]++;
          if (out.meta.used) events[EvUsed]++;
          if (out.meta.used && out.meta.dir != state[bound[lead_slot]].dir) events[EvUsedExit]++;
          if (out.meta.avail && view_enable && !out.meta.used) events[EvHeld]++;
        end
      end

      // Checkpoint records from the table and recent at the start of the cycle: own entries,
      // leading slot first, then recent. An own entry freed since the lookup is no candidate.
      candidates = '{bound[lead_slot], bound[1-lead_slot], recent[0], recent[1]};
      for (int i = 0; i < 2; i++) if (candidates[i] >= 0 && !state[candidates[i]].valid) candidates[i] = -1;
      pick_two(candidates, picked, picked_count);
      for (int i = 0; i < picked_count; i++) begin
        out.meta.cp[i].valid = 1'b1;
        out.meta.cp[i].entry = LoopEntryBits'(picked[i]);
        out.meta.cp[i].spec = LoopCountBits'(state[picked[i]].spec);
        out.meta.cp[i].in_sync = state[picked[i]].in_sync;
        out.meta.cp[i].exit_seen = state[picked[i]].exit_seen;
        if (count && picked[i] != bound[0] && picked[i] != bound[1]) events[EvRecordRecent]++;
      end
      if (count && picked_count == 2 && confident(picked[0]) && confident(picked[1]))
        events[EvRecordTwoConfident]++;
      return out;
    endfunction

    // Outcome of a branch at offset, given a block's end and taken bit: 0 continue, 1 exit, 2 none
    static function int slot_outcome(int unsigned offset, bit dir, int unsigned end_offset, bit taken);
      bit outcome;
      if (offset > end_offset) return 2;
      outcome = taken && (offset == end_offset);
      return (outcome == dir) ? 0 : 1;
    endfunction

    static function int unsigned advance_by(int unsigned spec, int outcome);
      unique case (outcome)
        0: return add_one(spec);
        1: return 0;
        default: return spec;
      endcase
    endfunction

    // The entries that the S2 block steps, from the table at the start of the cycle: own entries
    // valid then, at or before the final end, in sync or younger than their marker
    function void plan_advance(loop_in_t in);
      advance_count = 0;
      if (!in.advance_valid) return;
      for (int k = 0; k < 2; k++) begin
        int s;
        int e;
        bit taken;
        bit continues;
        s = (k == 0) ? lead_slot : 1 - lead_slot;
        e = bound[s];
        if (e < 0 || bound_offset[s] > in.s2_pred.end_offset || !state[e].valid) continue;
        taken = in.s2_pred.taken && in.s2_pred.end_offset == bound_offset[s];
        continues = taken == state[e].dir;
        if (state[e].in_sync) begin
          events[EvAdvanceSync]++;
        end else if (younger(in.s2_ptr, state[e].mark)) begin
          events[EvAdvanceOutOfSync]++;
          if (in.s2_ptr.phase != state[e].mark.phase) events[EvAdvanceAcrossWrap]++;
        end else begin
          events[EvAdvanceBeforeMarker]++;
          continue;
        end
        if (s == 1) events[EvAdvanceSlot1]++;
        advance_entry[advance_count] = e;
        advance_continues[advance_count] = continues;
        advance_spec[advance_count] = continues ? add_one(state[e].spec) : 0;
        advance_count++;
      end
      if (advance_count == 2) events[EvAdvanceTwo]++;
    endfunction

    function void restore(loop_in_t in, inout perf_out_t perf);
      sq_loop_meta_t meta;
      int step[MaxLoopEntries];
      bit restored[MaxLoopEntries];
      bit forced_out[MaxLoopEntries];
      int by_address;
      int restored_count;
      int kept;

      meta = in.restore_meta;
      foreach (step[e]) begin
        step[e] = 2;
        restored[e] = 1'b0;
        forced_out[e] = 1'b0;
      end

      // Steps of B's own entries and of the entry at the redirect's offset
      for (int s = 0; s < 2; s++) begin
        int e;
        if (!meta.hit[s]) continue;
        e = meta.entry[s];
        if (!state[e].valid || in.restore_empty) continue;
        step[e] = slot_outcome(state[e].offset, state[e].dir, in.restore_end, in.restore_taken);
      end
      by_address = in.restore_empty ? -1 : find(tag_of(in.restore_pc), in.restore_end);
      if (by_address >= 0) begin
        step[by_address] = slot_outcome(in.restore_end, state[by_address].dir, in.restore_end,
                                        in.restore_taken);
        events[EvRestoreAddress]++;
        if (!(meta.hit[0] && meta.entry[0] == by_address) &&
            !(meta.hit[1] && meta.entry[1] == by_address))
          events[EvRestoreAddressNoHit]++;
      end

      // Records saved in sync go back; one saved out of sync goes out of sync at B
      restored_count = 0;
      for (int i = 0; i < 2; i++) begin
        int e;
        if (!meta.cp[i].valid) continue;
        e = meta.cp[i].entry;
        if (!state[e].valid) continue;
        if (!meta.cp[i].in_sync) begin
          forced_out[e] = 1'b1;
          events[EvRestoreOutOfSyncRecord]++;
          continue;
        end
        restored[e] = 1'b1;
        restored_count++;
        state[e].spec = advance_by(meta.cp[i].spec, step[e]);
        state[e].in_sync = 1'b1;
        state[e].exit_seen = 1'b0;
        state[e].mark = in.restore_ptr;
        state[e].mark_live = 1'b1;
        if (!(meta.hit[0] && meta.entry[0] == e) && !(meta.hit[1] && meta.entry[1] == e))
          events[EvRestoreRecent]++;
        else if (in.restore_empty) events[EvRestoreEmpty]++;
        else events[int'(EvRestoreContinue)+step[e]]++;
      end
      if (restored_count == 2) events[EvRestoreTwo]++;

      for (int x = 0; x < entries; x++) begin
        if (restored[x] || !state[x].valid) continue;
        if (forced_out[x] || !state[x].in_sync ||
            (state[x].mark_live && at_or_younger(state[x].mark, in.restore_ptr))) begin
          if (state[x].in_sync) begin
            perf.desync++;
            events[EvDesync]++;
          end
          state[x].in_sync = 1'b0;
          state[x].mark = in.restore_ptr;
          state[x].mark_live = 1'b1;
          state[x].spec = 0;
          state[x].exit_seen = 1'b0;
        end else if (step[x] != 2) begin
          // An in-sync entry that no record names takes its step
          state[x].spec = advance_by(state[x].spec, step[x]);
          events[EvRestoreOwnUnrecorded]++;
        end
      end

      // recent holds the entries of the records saved in sync that are valid at the start of the
      // cycle, in record order
      recent = '{-1, -1};
      kept = 0;
      for (int i = 0; i < 2; i++)
        if (meta.cp[i].valid && meta.cp[i].in_sync && state[meta.cp[i].entry].valid) begin
          recent[kept] = meta.cp[i].entry;
          kept++;
        end
    endfunction

    function void free(int e);
      state[e].valid = 1'b0;
      state[e].age = 0;
    endfunction

    // One cycle: perf outputs of the cycle, then the state at the next edge. The S2 binding must
    // have been formed by bind_s2() in the same cycle.
    function perf_out_t step(loop_in_t in);
      perf_out_t perf;
      bit [MaxLoopEntries-1:0] trained;
      bit [1:0] executed;
      bit [1:0] outcome;
      bit [1:0] tage_taken;
      bit [1:0] held;
      bit [1:0] loop_for;
      bit [MaxLoopEntries-1:0] leaving;
      int unsigned tag;
      int allocated;
      int picked[2];
      int picked_count;

      perf.right = '0;
      perf.wrong = '0;
      perf.lost = '0;
      perf.desync = 0;
      trained = '0;
      leaving = '0;
      allocated = -1;

      // The S2 advance, the S1 values and the recent pick, all from the start of the cycle
      plan_advance(in);
      if (in.lookup_valid) form_view(in.lookup_pc, in.enable);
      if (in.advance_valid) begin
        int candidates[4];
        candidates = '{-1, -1, recent[0], recent[1]};
        for (int k = 0; k < advance_count; k++) candidates[k] = advance_entry[k];
        pick_two(candidates, picked, picked_count);
      end

      if (in.restore_valid) restore(in, perf);

      // Commit update: training and perf events
      if (in.retire_valid && in.update.valid) begin
        sq_br_slot_t loop_slot;
        int lead_entry;
        tag = tag_of(in.update.pc);
        loop_slot = in.update.pred_slots[in.update.meta.loop.slot];
        lead_entry = in.update.meta.loop.entry[in.update.meta.loop.slot];
        for (int j = 0; j < 2; j++) begin
          sq_pd_cfi_t cfi;
          cfi = in.update.pd.cfi[j];
          executed[j] = cfi.valid && cfi.kind == SqCfiBranch && cfi.offset <= in.update.end_offset;
          outcome[j] = in.update.br_taken[j];
          tage_taken[j] = 1'b0;
          for (int s = 1; s >= 0; s--)
            if (in.update.pred_slots[s].valid && in.update.pred_slots[s].offset == cfi.offset)
              tage_taken[j] = in.update.meta.tage[s].taken;
          loop_for[j] = executed[j] && in.update.meta.loop.hit[in.update.meta.loop.slot] &&
              loop_slot.valid && loop_slot.offset == cfi.offset;
          held[j] = executed[j] && find(tag, cfi.offset) >= 0;
          if (loop_for[j] && in.update.meta.loop.used) begin
            perf.right[j] = in.update.meta.loop.dir == outcome[j];
            perf.wrong[j] = in.update.meta.loop.dir != outcome[j];
          end
          perf.lost[j] = loop_for[j] && in.update.meta.loop.confident &&
              !in.update.meta.loop.avail;
          if (loop_for[j] && in.update.meta.loop.avail && find(tag, cfi.offset) != lead_entry)
            events[EvChargeStale]++;
          if (perf.right[j]) events[EvRight]++;
          if (perf.wrong[j]) events[EvWrong]++;
          if (perf.lost[j]) events[EvLost]++;

          // Usefulness against TAGE and the corrector, from the metadata alone
          if (loop_for[j] && in.update.meta.loop.avail &&
              in.update.meta.loop.dir != in.update.meta.loop.other_dir) begin
            if (in.update.meta.loop.dir == outcome[j]) begin
              if (useful < UsefulMax) useful++;
              events[EvUsefulUp]++;
            end else begin
              if (useful > UsefulMin) useful--;
              events[EvUsefulDown]++;
            end
          end
        end

        for (int j = 0; j < 2; j++) begin
          int e;
          if (!executed[j]) continue;
          e = find(tag, in.update.pd.cfi[j].offset);
          if (e < 0) continue;
          trained[e] = 1'b1;
          if (outcome[j] == state[e].dir) begin
            if (state[e].committed == CountMax) begin
              free(e);
              leaving[e] = 1'b1;
              events[EvFreeOverflow]++;
              continue;
            end
            state[e].committed++;
          end else begin
            if (state[e].committed == 0) begin
              free(e);
              leaving[e] = 1'b1;
              events[EvFreeExit]++;
              continue;
            end
            if (state[e].committed == state[e].trip) begin
              if (state[e].conf < ConfMax) state[e].conf++;
              if (state[e].conf == ConfMax) events[EvConfident]++;
            end else begin
              state[e].trip = state[e].committed;
              state[e].conf = 0;
            end
            state[e].committed = 0;
          end
          // Only the entry that the metadata names, while it still holds the branch
          if (loop_for[j] && in.update.meta.loop.avail && e == lead_entry) begin
            if (in.update.meta.loop.dir == outcome[j] &&
                in.update.meta.loop.other_dir != outcome[j]) begin
              if (state[e].age < AgeMax) state[e].age++;
              events[EvAgeRise]++;
            end
            if (in.update.meta.loop.dir != outcome[j]) state[e].conf = 0;
          end
        end
      end

      // Resync of the entries whose mark retires
      if (in.retire_valid) begin
        for (int e = 0; e < entries; e++) begin
          if (state[e].mark != in.retire_ptr) continue;
          if (state[e].valid && !state[e].in_sync) begin
            events[EvResync]++;
            if (state[e].exit_seen) events[EvResyncAfterExit]++;
            if (in.advance_valid && (bound[0] == e || bound[1] == e))
              events[EvResyncWithAdvance]++;
            state[e].in_sync = 1'b1;
            if (!state[e].exit_seen) begin
              state[e].spec = state[e].committed + state[e].spec;
              if (state[e].spec > CountMax) state[e].spec = CountMax;
            end
            state[e].exit_seen = 1'b0;

            // The youngest block is at or younger than every advance since the marker
            state[e].mark = in.youngest;
            state[e].mark_live = in.youngest != in.retire_ptr;
            continue;
          end
          state[e].mark_live = 1'b0;
        end
      end

      // An in-sync entry with no advance in flight counts what has committed
      for (int e = 0; e < entries; e++) begin
        if (!state[e].valid || !state[e].in_sync || state[e].mark_live) continue;
        if (state[e].spec != state[e].committed) events[EvRepair]++;
        state[e].spec = state[e].committed;
      end

      // Allocation for the first branch that no entry holds and TAGE got wrong
      if (in.retire_valid && in.update.valid) begin
        for (int j = 0; j < 2; j++) begin
          int victim;
          if (!executed[j] || held[j] || tage_taken[j] == outcome[j]) continue;
          victim = -1;
          for (int e = 0; e < entries && victim < 0; e++)
            if (state[e].age == 0 && !trained[e]) victim = e;
          if (victim < 0) begin
            // An entry of age 0 that this block trained is no victim, and the table ages
            for (int e = 0; e < entries; e++) begin
              if (state[e].age == 0 && trained[e]) events[EvAgingTrained]++;
              if (state[e].age > 0) state[e].age--;
            end
            events[EvAging]++;
          end else begin
            state[victim].valid = 1'b1;
            state[victim].tag = tag;
            state[victim].offset = in.update.pd.cfi[j].offset;
            state[victim].dir = !outcome[j];
            state[victim].trip = 0;
            state[victim].committed = 0;
            state[victim].conf = 0;
            state[victim].age = AgeMax;
            state[victim].spec = 0;
            state[victim].exit_seen = 1'b0;
            state[victim].mark = in.youngest;
            state[victim].in_sync = in.youngest == in.retire_ptr;
            state[victim].mark_live = !state[victim].in_sync;
            leaving[victim] = 1'b1;
            allocated = victim;
            events[EvAllocate]++;
            if (state[victim].in_sync) events[EvAllocateInSync]++;
          end
          break;
        end
      end

      // The planned advance on the entries as the cycle's retirement left them: a resync comes
      // first, and an allocation or a free of the same entry wins
      for (int k = 0; k < advance_count; k++) begin
        int e;
        e = advance_entry[k];
        if (e == allocated) begin
          events[EvAllocateOverAdvance]++;
          continue;
        end
        if (!state[e].valid) continue;
        if (state[e].in_sync) begin
          state[e].spec = advance_continues[k] ? add_one(state[e].spec) : 0;
          state[e].mark = in.s2_ptr;
          state[e].mark_live = 1'b1;
        end else begin
          state[e].spec = advance_continues[k] ? add_one(state[e].spec) : 0;
          if (!advance_continues[k]) state[e].exit_seen = 1'b1;
        end
      end

      // The pick, or a restore's list, loses the entries that the cycle frees or allocates
      if (in.advance_valid && !in.restore_valid) recent = picked;
      foreach (recent[i]) if (recent[i] >= 0 && leaving[recent[i]]) recent[i] = -1;

      if (in.stage) begin
        view_valid = 1'b1;
        view = s1_view;
        view_enable = s1_enable;
        view_useful = s1_useful;
        view_start = s1_start;
      end
      return perf;
    endfunction

    static function string event_name(event_e event_id);
      return event_id.name();
    endfunction
  endclass

endpackage
