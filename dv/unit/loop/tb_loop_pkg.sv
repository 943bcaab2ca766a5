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
    int unsigned since;
  } entry_t;

  // Inputs of one cycle
  typedef struct {
    bit enable;
    bit lookup_valid;
    sq_vaddr_t lookup_pc;
    sq_br_slot_t [1:0] lookup_slots;
    bit advance_valid;
    sq_ftq_ptr_t advance_ptr;
    sq_pred_t advance_pred;
    bit restore_valid;
    sq_ftq_ptr_t restore_ptr;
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
    EvRestoreKeptOut,
    EvRestoreActive,
    EvRestoreOutOfSync,
    EvRestoreRebase,
    EvRestoreRebaseLost,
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
    EvActiveOtherSlot,
    EvActiveNotAdvanced,
    EvCheckpointActive,
    EvCheckpointActiveBound,
    EvCheckpointSlot1,
    EvLeadSlot1,
    EvSinceUnknown,
    EvChargeStale,
    EvHeld,
    EvUsefulUp,
    EvUsefulDown,
    EvCount
  } event_e;

  function automatic string meta_text(sq_loop_meta_t meta);
    return $sformatf("cp %b hit %b slot %b entry %0d spec %0d sync %b exit %b conf %b avail %b used %b dir %b other %b",
                     meta.cp, meta.hit, meta.slot, meta.entry, meta.spec, meta.in_sync,
                     meta.exit_seen, meta.confident, meta.avail, meta.used, meta.dir,
                     meta.other_dir);
  endfunction

  class loop_model;
    int unsigned entries;
    int unsigned packet_bits;
    int unsigned packet_hw;
    int unsigned since_unknown;
    entry_t state[MaxLoopEntries];
    int unsigned events[EvCount];

    // Usefulness counter, and the active entry
    int useful;
    bit active_valid;
    int unsigned active;
    string active_cause;

    // Other candidates of the active entry while the specification leaves the choice open
    int alternatives[$];
    event_e alternative_events[$];

    // Entries bound by this cycle's lookup per slot, and its checkpointed entry, for the advance
    int bound[2];
    int unsigned bound_offset[2];
    int checkpointed;

    function new(bit small_build);
      sq_cfg_t cfg;
      cfg = small_build ? SqSmallCfg : SqLargeCfg;
      entries = cfg.LoopEntries;
      packet_bits = $clog2(cfg.FetchBytes);
      packet_hw = cfg.FetchBytes / 2;
      since_unknown = small_build ? 31 : 63;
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
      checkpointed = -1;
      useful = UsefulReset;
      active_valid = 1'b0;
      active = 0;
      close_alternatives();
    endfunction

    // Active entry as an int, -1 when there is none
    function int active_entry();
      return active_valid ? int'(active) : -1;
    endfunction

    function void set_active(int e);
      active_valid = e >= 0;
      if (e >= 0) active = e;
    endfunction

    function void add_alternative(int e, event_e event_id);
      if (e == active_entry()) return;
      foreach (alternatives[i]) if (alternatives[i] == e) return;
      alternatives.push_back(e);
      alternative_events.push_back(event_id);
    endfunction

    function void close_alternatives();
      alternatives.delete();
      alternative_events.delete();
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

    // Entry that the active register takes from the entries of one advance, slot 0's first
    function int choose_active(int advanced[$]);
      if (advanced.size() == 0) return -1;
      if (advanced.size() == 2 && advanced[1] == checkpointed) return advanced[1];
      return advanced[0];
    endfunction

    function bit confident(int e);
      return e >= 0 && state[e].conf == ConfMax;
    endfunction

    function bit predicted_dir(int e);
      return (state[e].spec != state[e].trip) ? state[e].dir : !state[e].dir;
    endfunction

    // S1 lookup, from the state at the start of the cycle. Only the leading entry predicts. The
    // checkpoint takes a confident leading entry, else the active entry, else slot 0's bound entry,
    // else slot 1's.
    function lookup_out_t lookup(loop_in_t in, bit count);
      lookup_out_t out;
      int unsigned tag;
      int unsigned start;
      int lead;
      int cp;
      int cp_slot;
      entry_t entry;

      out.use_slot = '0;
      out.dir = '0;
      out.meta = '0;
      bound = '{-1, -1};
      checkpointed = -1;
      if (!in.lookup_valid) return out;
      tag = tag_of(in.lookup_pc);
      start = start_of(in.lookup_pc);
      for (int s = 0; s < 2; s++) begin
        if (!in.lookup_slots[s].valid || in.lookup_slots[s].kind != SqCfiBranch) continue;
        if (int'(in.lookup_slots[s].offset) < start) continue;
        bound[s] = find(tag, in.lookup_slots[s].offset);
        bound_offset[s] = in.lookup_slots[s].offset;
      end

      // Leading entry: slot 0's when confident, slot 1's when only that one is
      lead = -1;
      if (bound[0] >= 0 && bound[1] >= 0) lead = confident(bound[0]) ? 0 : confident(bound[1]) ? 1 : -1;
      else if (bound[0] >= 0) lead = 0;
      else if (bound[1] >= 0) lead = 1;

      // Checkpointed entry and the slot it is bound to
      cp = -1;
      cp_slot = -1;
      if (lead >= 0 && confident(bound[lead])) begin
        cp = bound[lead];
        cp_slot = lead;
      end else if (active_valid) begin
        cp = int'(active);
        for (int s = 1; s >= 0; s--) if (bound[s] == cp) cp_slot = s;
      end else if (bound[0] >= 0) begin
        cp = bound[0];
        cp_slot = 0;
      end else if (bound[1] >= 0) begin
        cp = bound[1];
        cp_slot = 1;
      end
      if (cp < 0) return out;
      checkpointed = cp;
      entry = state[cp];
      out.meta.cp = 1'b1;
      out.meta.entry = LoopEntryBits'(cp);
      out.meta.spec = LoopCountBits'(entry.spec);
      out.meta.in_sync = entry.in_sync;
      out.meta.exit_seen = entry.exit_seen;
      if (count && cp_slot < 0) events[EvCheckpointActive]++;
      if (count && cp_slot >= 0 && active_valid && cp == int'(active) && !confident(cp))
        events[EvCheckpointActiveBound]++;
      if (cp_slot < 0) return out;

      out.meta.hit = 1'b1;
      out.meta.slot = cp_slot[0];
      out.meta.confident = confident(cp);
      out.meta.avail = out.meta.confident && entry.in_sync;
      out.meta.used = out.meta.avail && in.enable && useful >= 0;
      out.meta.dir = predicted_dir(cp);
      out.use_slot[cp_slot] = out.meta.used;
      out.dir[cp_slot] = out.meta.dir;
      if (count) begin
        events[EvLookupHit]++;
        if (cp_slot == 1) events[EvCheckpointSlot1]++;
        if (cp_slot == 1 && bound[0] >= 0 && out.meta.confident) events[EvLeadSlot1]++;
        if (out.meta.used) events[EvUsed]++;
        if (out.meta.used && out.meta.dir != entry.dir) events[EvUsedExit]++;
        if (out.meta.avail && in.enable && !out.meta.used) events[EvHeld]++;
      end
      return out;
    endfunction

    // Outcome of a slot at offset, given a block's end and taken bit: 0 continue, 1 exit, 2 not reached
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

    function void restore(loop_in_t in, inout perf_out_t perf);
      sq_loop_meta_t meta;
      int e;
      bit stale;
      int outcome;
      int unsigned rebased;

      meta = in.restore_meta;
      e = meta.cp ? int'(meta.entry) : -1;
      stale = 1'b1;
      if (e >= 0) begin
        stale = !state[e].valid ||
            (!state[e].in_sync && at_or_younger(state[e].mark, in.restore_ptr));
        if (meta.in_sync && stale) events[EvRestoreKeptOut]++;

        // Step of the checkpointed entry: only a bound one has one
        outcome = 2;
        if (meta.hit && !in.restore_empty)
          outcome = slot_outcome(state[e].offset, state[e].dir, in.restore_end, in.restore_taken);

        if (!stale && meta.in_sync) begin
          state[e].spec = advance_by(meta.spec, outcome);
          state[e].in_sync = 1'b1;
          state[e].exit_seen = 1'b0;
          state[e].mark = in.restore_ptr;
          state[e].mark_live = 1'b1;
          if (!meta.hit) events[EvRestoreActive]++;
          else if (in.restore_empty) events[EvRestoreEmpty]++;
          else events[int'(EvRestoreContinue)+outcome]++;
        end else if (!stale && !meta.in_sync && !state[e].in_sync) begin
          state[e].spec = advance_by(meta.spec, outcome);
          state[e].exit_seen = meta.exit_seen || outcome == 1;
          events[EvRestoreOutOfSync]++;
        end else if (!stale && !meta.in_sync &&
                     (meta.exit_seen || state[e].since != since_unknown)) begin
          // Resynced since B's lookup, at the marker that the checkpoint counted from
          rebased = meta.exit_seen ? meta.spec :
              state[e].committed - state[e].since + meta.spec;
          if (rebased > CountMax) rebased = CountMax;
          state[e].spec = advance_by(rebased, outcome);
          state[e].in_sync = 1'b1;
          state[e].exit_seen = 1'b0;
          state[e].mark = in.restore_ptr;
          state[e].mark_live = 1'b1;
          events[EvRestoreRebase]++;
        end else begin
          // Stale, or resynced with the count since the resync lost: out of sync below
          if (!stale) events[EvRestoreRebaseLost]++;
          e = -1;
        end
      end

      // The active entry goes back to the one of the checkpoint, unless that is stale
      close_alternatives();
      active_valid = meta.cp && !stale;
      active = meta.entry;
      active_cause = $sformatf("restore of %0d:%0d, checkpoint %p, entry %p", in.restore_ptr.phase,
                               in.restore_ptr.idx, meta, state[meta.entry]);

      // Entries advanced by squashed blocks, and every out-of-sync entry
      for (int x = 0; x < entries; x++) begin
        if (x == e || !state[x].valid) continue;
        if ((state[x].mark_live && at_or_younger(state[x].mark, in.restore_ptr)) ||
            !state[x].in_sync) begin
          if (state[x].in_sync) begin
            perf.desync++;
            events[EvDesync]++;
          end
          state[x].in_sync = 1'b0;
          state[x].mark = in.restore_ptr;
          state[x].mark_live = 1'b1;
          state[x].spec = 0;
          state[x].exit_seen = 1'b0;
        end
      end
    endfunction

    function void free(int e);
      state[e].valid = 1'b0;
      state[e].age = 0;
      if (active == e) active_valid = 1'b0;
      foreach (alternatives[i]) if (alternatives[i] == e) alternatives[i] = -1;
    endfunction

    // One cycle: perf outputs of the cycle, then the state at the next edge
    function perf_out_t step(loop_in_t in);
      perf_out_t perf;
      bit [MaxLoopEntries-1:0] trained;
      bit [1:0] executed;
      bit [1:0] outcome;
      bit [1:0] tage_taken;
      bit [1:0] held;
      bit [1:0] loop_for;
      int unsigned tag;
      int allocated;

      perf.right = '0;
      perf.wrong = '0;
      perf.lost = '0;
      perf.desync = 0;
      trained = '0;
      allocated = -1;

      if (in.restore_valid) restore(in, perf);

      // Commit update: training and perf events
      if (in.retire_valid && in.update.valid) begin
        tag = tag_of(in.update.pc);
        for (int j = 0; j < 2; j++) begin
          sq_pd_cfi_t cfi;
          sq_br_slot_t loop_slot;
          cfi = in.update.pd.cfi[j];
          executed[j] = cfi.valid && cfi.kind == SqCfiBranch && cfi.offset <= in.update.end_offset;
          outcome[j] = in.update.br_taken[j];
          tage_taken[j] = 1'b0;
          for (int s = 1; s >= 0; s--)
            if (in.update.pred_slots[s].valid && in.update.pred_slots[s].offset == cfi.offset)
              tage_taken[j] = in.update.meta.tage[s].taken;
          loop_slot = in.update.pred_slots[in.update.meta.loop.slot];
          loop_for[j] = executed[j] && in.update.meta.loop.hit && loop_slot.valid &&
              loop_slot.offset == cfi.offset;
          held[j] = executed[j] && find(tag, cfi.offset) >= 0;
          if (loop_for[j] && in.update.meta.loop.used) begin
            perf.right[j] = in.update.meta.loop.dir == outcome[j];
            perf.wrong[j] = in.update.meta.loop.dir != outcome[j];
          end
          perf.lost[j] = loop_for[j] && in.update.meta.loop.confident &&
              !in.update.meta.loop.in_sync;
          if (loop_for[j] && in.update.meta.loop.avail &&
              find(tag, cfi.offset) != int'(in.update.meta.loop.entry))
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
              events[EvFreeOverflow]++;
              continue;
            end
            state[e].committed++;
            if (state[e].since != since_unknown) begin
              state[e].since++;
              if (state[e].since == since_unknown) events[EvSinceUnknown]++;
            end
          end else begin
            if (state[e].committed == 0) begin
              free(e);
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
            state[e].since = since_unknown;
          end
          // Only the entry that the metadata names, while it still holds the branch
          if (loop_for[j] && in.update.meta.loop.avail && e == in.update.meta.loop.entry) begin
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
            state[e].since = 0;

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
            state[victim].since = since_unknown;
            state[victim].exit_seen = 1'b0;
            state[victim].mark = in.youngest;
            state[victim].in_sync = in.youngest == in.retire_ptr;
            state[victim].mark_live = !state[victim].in_sync;
            if (active == victim) active_valid = 1'b0;
            foreach (alternatives[i]) if (alternatives[i] == victim) alternatives[i] = -1;
            allocated = victim;
            events[EvAllocate]++;
            if (state[victim].in_sync) events[EvAllocateInSync]++;
          end
          break;
        end
      end

      // S1-to-S2 advance of every bound entry at or before the final end. The active entry takes
      // the advanced one, the checkpointed one when two advance.
      if (in.advance_valid) begin
        int advanced[$];
        int reached[$];
        int chosen;
        for (int s = 0; s < 2; s++) begin
          int e;
          bit taken;
          bit continues;
          e = bound[s];
          if (e < 0 || bound_offset[s] > in.advance_pred.end_offset) continue;

          // An entry freed by this cycle's training neither advances nor becomes active
          if (!state[e].valid) continue;
          if (e == allocated) begin
            events[EvAllocateOverAdvance]++;
            continue;
          end
          reached.push_back(e);
          taken = in.advance_pred.taken && in.advance_pred.end_offset == bound_offset[s];
          continues = taken == state[e].dir;
          if (state[e].in_sync) begin
            state[e].spec = continues ? add_one(state[e].spec) : 0;
            state[e].mark = in.advance_ptr;
            state[e].mark_live = 1'b1;
            events[EvAdvanceSync]++;
          end else if (younger(in.advance_ptr, state[e].mark)) begin
            state[e].spec = continues ? add_one(state[e].spec) : 0;
            if (!continues) state[e].exit_seen = 1'b1;
            events[EvAdvanceOutOfSync]++;
            if (in.advance_ptr.phase != state[e].mark.phase) events[EvAdvanceAcrossWrap]++;
          end else begin
            events[EvAdvanceBeforeMarker]++;
            continue;
          end
          if (s == 1) events[EvAdvanceSlot1]++;
          advanced.push_back(e);
        end
        if (advanced.size() == 2) events[EvAdvanceTwo]++;

        // The specification leaves two choices open, so the model keeps the other candidates
        // until a checkpoint tells them apart: which entry is taken when two advance and neither
        // is checkpointed, and whether an out-of-sync entry bound at or before the end counts
        // when the block is not younger than its marker
        chosen = choose_active(advanced);
        if (chosen >= 0 || reached.size() > 0) begin
          if (chosen >= 0) begin
            close_alternatives();
            set_active(chosen);
          end
          if (advanced.size() == 2 && chosen != checkpointed)
            add_alternative(advanced[1], EvActiveOtherSlot);
          if (reached.size() != advanced.size()) begin
            add_alternative(choose_active(reached), EvActiveNotAdvanced);
            if (reached.size() == 2 && reached[0] != checkpointed && reached[1] != checkpointed)
              add_alternative(reached[1], EvActiveNotAdvanced);
          end
          active_cause = $sformatf("advance of %0d:%0d, bound %0d %0d, checkpoint %0d, entry %p",
                                   in.advance_ptr.phase, in.advance_ptr.idx, bound[0], bound[1],
                                   checkpointed, state[active]);
        end
      end
      return perf;
    endfunction

    static function string event_name(event_e event_id);
      return event_id.name();
    endfunction
  endclass

endpackage
