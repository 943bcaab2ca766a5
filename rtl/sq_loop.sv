// Loop predictor. Entries in flops are matched by packet in S1 and bound to a BTB slot by their
// offset, and a confident, in-sync entry predicts the exit when its speculative count reaches the
// trip count. The count advances as blocks enter S2 and is put back at a redirect from the block's
// checkpoint, which holds a confident bound entry or else the last one to advance. An entry that
// lost track waits for its marker block to retire to be in sync again.
module sq_loop
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // S1 lookup: block PC and the BTB slots as read
    input  logic                 lookup_valid_i,
    input  sq_vaddr_t            lookup_pc_i,
    input  sq_br_slot_t   [ 1:0] lookup_slots_i,
    output logic          [ 1:0] lookup_use_o,
    output logic          [ 1:0] lookup_dir_o,
    output sq_loop_meta_t        lookup_meta_o,

    // S1-to-S2 advance of the looked-up block
    input logic        advance_valid_i,
    input sq_ftq_ptr_t advance_ptr_i,
    input sq_pred_t    advance_pred_i,

    // Redirect restore of block B, in the cycle the FTQ returns its checkpoint
    input logic          restore_valid_i,
    input sq_ftq_ptr_t   restore_ptr_i,
    input sq_loop_meta_t restore_meta_i,
    input sq_hw_t        restore_end_i,
    input logic          restore_taken_i,
    input logic          restore_empty_i,

    // Retirement, with the block's commit update in the same cycle
    input logic            retire_valid_i,
    input sq_ftq_ptr_t     retire_ptr_i,
    input sq_pred_update_t update_i,

    // Youngest block allocated in the FTQ
    input sq_ftq_ptr_t youngest_ptr_i,

    // Performance events
    output logic [            1:0] perf_right_o,
    output logic [            1:0] perf_wrong_o,
    output logic [            1:0] perf_lost_o,
    output logic [LoopEntryBits:0] perf_desync_o
);

  localparam int unsigned Entries = Cfg.LoopEntries;
  localparam int unsigned IndexBits = $clog2(Entries);
  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;
  localparam int unsigned PacketBits = $clog2(Cfg.FetchBytes);
  localparam int unsigned SlotBits = $clog2(Halfwords);
  localparam int unsigned MarkIdxBits = $clog2(Cfg.FtqEntries);
  localparam sq_hw_t LastHw = sq_hw_t'(Halfwords - 1);
  localparam sq_hw_t OutsideMask = ~LastHw;
  localparam logic [LoopConfBits-1:0] ConfMax = '1;
  localparam logic [LoopAgeBits-1:0] AgeMax = '1;
  localparam int unsigned UsefulBits = 4;

  typedef logic [LoopTagBits-1:0] tag_t;
  typedef logic [LoopCountBits-1:0] count_t;
  typedef logic [SlotBits-1:0] slot_offset_t;
  typedef logic [IndexBits-1:0] index_t;
  typedef logic [MarkIdxBits-1:0] since_t;
  typedef logic signed [UsefulBits-1:0] useful_t;

  localparam count_t CountMax = '1;
  localparam since_t SinceUnknown = '1;
  localparam useful_t UsefulMax = useful_t'((1 << (UsefulBits - 1)) - 1);
  localparam useful_t UsefulMin = useful_t'(1 << (UsefulBits - 1));
  localparam useful_t UsefulReset = '1;

  // FTQ pointer with its wrap bit, cut to the queue size
  typedef struct packed {
    logic phase;
    logic [MarkIdxBits-1:0] idx;
  } mark_t;

  typedef struct packed {
    tag_t tag;
    slot_offset_t offset;
    logic dir;
    count_t trip;
    count_t committed;
    count_t spec;
    logic [LoopConfBits-1:0] conf;
    logic exit_seen;
    mark_t mark;
    since_t since;
  } entry_t;

  typedef enum logic [1:0] {
    StepNone,
    StepContinue,
    StepExit
  } step_e;

  function automatic mark_t mark_of(input sq_ftq_ptr_t ptr);
    mark_t mark;
    mark.phase = ptr.phase;
    mark.idx = ptr.idx[MarkIdxBits-1:0];
    return mark;
  endfunction

  // Age order of two blocks in flight
  function automatic logic younger(input mark_t x, input mark_t y);
    return (x.phase == y.phase) ? (x.idx > y.idx) : (x.idx < y.idx);
  endfunction

  function automatic tag_t packet_tag(input logic [VaddrBits-1:PacketBits] packet);
    tag_t tag;
    tag = '0;
    for (int unsigned bit_index = PacketBits; bit_index < VaddrBits; bit_index++) begin
      tag[(bit_index-PacketBits)%LoopTagBits] ^= packet[bit_index];
    end
    return tag;
  endfunction

  function automatic count_t count_step(input count_t count, input step_e step);
    unique case (step)
      StepContinue: return (count == CountMax) ? count : count + 1'b1;
      StepExit: return '0;
      default: return count;
    endcase
  endfunction

  function automatic count_t count_add(input count_t left, input count_t right);
    return ({1'b0, left} + {1'b0, right} > {1'b0, CountMax}) ? CountMax : left + right;
  endfunction

  // Outcome of the branch at an offset in a block with the given end
  function automatic step_e block_step(input slot_offset_t offset, input logic dir,
                                       input sq_hw_t end_offset, input logic taken);
    logic outcome;
    if (sq_hw_t'(offset) > end_offset) return StepNone;
    outcome = taken && (end_offset == sq_hw_t'(offset));
    return (outcome == dir) ? StepContinue : StepExit;
  endfunction

  function automatic index_t first_set(input logic [Entries-1:0] vector);
    for (int i = 0; i < Entries; i++) begin
      if (vector[i]) return index_t'(i);
    end
    return '0;
  endfunction

  // Entries
  entry_t [Entries-1:0] entry_q;
  entry_t [Entries-1:0] entry_d;
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] valid_d;
  logic [Entries-1:0] in_sync_q;
  logic [Entries-1:0] in_sync_d;
  logic [Entries-1:0] mark_live_q;
  logic [Entries-1:0] mark_live_d;
  logic [Entries-1:0][LoopAgeBits-1:0] age_q;
  logic [Entries-1:0][LoopAgeBits-1:0] age_d;

  // Last entry to advance, and the loop predictor's record against TAGE and the corrector
  logic active_valid_q;
  logic active_valid_d;
  index_t active_index_q;
  index_t active_index_d;
  useful_t useful_q;
  useful_t useful_d;

  // S1 lookup
  sq_hw_t lookup_start;
  tag_t lookup_tag;
  logic [Entries-1:0] tag_hit;
  logic [Entries-1:0] predicts;
  logic [Entries-1:0] predicted_dir;
  logic [Halfwords-1:0] offset_conf;
  logic [Halfwords-1:0] offset_use;
  logic [Halfwords-1:0] offset_dir;
  logic [1:0] slot_ok;
  slot_offset_t [1:0] slot_offset;
  logic [1:0][Entries-1:0] bound;
  logic [1:0] slot_use;
  logic [1:0] slot_bound;
  logic [1:0] slot_conf;
  index_t [1:0] slot_index;
  logic checkpoint_valid;
  logic checkpoint_hit;
  logic checkpoint_slot;
  index_t checkpoint_index;

  assign lookup_start = sq_hw_t'(lookup_pc_i[PacketBits-1:1]);
  assign lookup_tag   = packet_tag(lookup_pc_i[VaddrBits-1:PacketBits]);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      tag_hit[i] = valid_q[i] && (entry_q[i].tag == lookup_tag);
      predicts[i] = in_sync_q[i] && (entry_q[i].conf == ConfMax);
      predicted_dir[i] = (entry_q[i].spec == entry_q[i].trip) ? !entry_q[i].dir : entry_q[i].dir;
    end
  end

  // The packet's predictions per halfword come from flops alone, so the BTB's slot offsets meet
  // only a select here, in parallel with TAGE's tag compares
  always_comb begin
    for (int h = 0; h < Halfwords; h++) begin
      offset_conf[h] = 1'b0;
      offset_use[h] = 1'b0;
      offset_dir[h] = 1'b0;
      for (int i = 0; i < Entries; i++) begin
        if (tag_hit[i] && entry_q[i].offset == slot_offset_t'(h)) begin
          offset_conf[h] = offset_conf[h] | (entry_q[i].conf == ConfMax);
          offset_use[h] = offset_use[h] | predicts[i];
          offset_dir[h] = offset_dir[h] | (predicts[i] & predicted_dir[i]);
        end
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot
    assign slot_offset[s] = lookup_slots_i[s].offset[SlotBits-1:0];
    assign slot_ok[s] = lookup_valid_i && lookup_slots_i[s].valid &&
        (lookup_slots_i[s].kind == SqCfiBranch) && (lookup_slots_i[s].offset >= lookup_start) &&
        ((lookup_slots_i[s].offset & OutsideMask) == '0);
    for (genvar i = 0; i < Entries; i++) begin : g_bound
      assign bound[s][i] = slot_ok[s] && tag_hit[i] && (entry_q[i].offset == slot_offset[s]);
    end
    assign lookup_dir_o[s] = offset_dir[slot_offset[s]];
    assign slot_bound[s] = (bound[s] != '0);
    assign slot_conf[s] = slot_ok[s] && offset_conf[slot_offset[s]];
    assign slot_index[s] = first_set(bound[s]);
  end

  // A confident entry on slot 0 wins over one on slot 1
  assign slot_use[0] = slot_ok[0] && offset_use[slot_offset[0]];
  assign slot_use[1] = slot_ok[1] && !slot_conf[0] && offset_use[slot_offset[1]];
  assign lookup_use_o = (enable_i && (useful_q >= 0)) ? slot_use : 2'b00;

  // Checkpoint of a confident bound entry, else of the active entry, else of a bound one. A body
  // branch that mispredicts often tends to hold a young entry of its own, and its block must
  // still checkpoint the loop entry that advanced before it.
  always_comb begin
    checkpoint_valid = 1'b1;
    checkpoint_hit = 1'b1;
    checkpoint_slot = 1'b0;
    checkpoint_index = slot_index[0];
    if (slot_conf[0]) begin
      checkpoint_slot = 1'b0;
    end else if (slot_conf[1]) begin
      checkpoint_slot = 1'b1;
      checkpoint_index = slot_index[1];
    end else if (active_valid_q) begin
      checkpoint_index = active_index_q;
      checkpoint_hit = (slot_bound[0] && slot_index[0] == active_index_q) ||
          (slot_bound[1] && slot_index[1] == active_index_q);
      checkpoint_slot = !(slot_bound[0] && slot_index[0] == active_index_q);
    end else if (slot_bound[0]) begin
      checkpoint_slot = 1'b0;
    end else if (slot_bound[1]) begin
      checkpoint_slot = 1'b1;
      checkpoint_index = slot_index[1];
    end else begin
      checkpoint_valid = 1'b0;
      checkpoint_hit = 1'b0;
    end
  end

  always_comb begin
    lookup_meta_o = '0;
    if (checkpoint_valid) begin
      lookup_meta_o.cp = 1'b1;
      lookup_meta_o.entry = LoopEntryBits'(checkpoint_index);
      lookup_meta_o.spec = entry_q[checkpoint_index].spec;
      lookup_meta_o.in_sync = in_sync_q[checkpoint_index];
      lookup_meta_o.exit_seen = entry_q[checkpoint_index].exit_seen;
    end
    if (checkpoint_hit) begin
      lookup_meta_o.hit = 1'b1;
      lookup_meta_o.slot = checkpoint_slot;
      lookup_meta_o.confident = (entry_q[checkpoint_index].conf == ConfMax);
      lookup_meta_o.avail = slot_use[checkpoint_slot];
      lookup_meta_o.used = lookup_use_o[checkpoint_slot];
      lookup_meta_o.dir = predicted_dir[checkpoint_index];
    end
  end

  // Advance of the S1 block by its final prediction. A bound entry that the checkpoint does not
  // name advances as well, because its count would otherwise miss this pass while it stays in
  // sync. A redirect naming this block takes it out of sync through its mark.
  step_e [Entries-1:0] advance_step;
  mark_t advance_mark;

  assign advance_mark = mark_of(advance_ptr_i);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      advance_step[i] = StepNone;
      if (advance_valid_i && (bound[0][i] || bound[1][i])) begin
        advance_step[i] = block_step(
            entry_q[i].offset, entry_q[i].dir, advance_pred_i.end_offset, advance_pred_i.taken
        );
      end
    end
  end

  // Restore of block B: the checkpointed entry, when the checkpoint still describes it. An entry
  // out of sync with a marker at or younger than B was allocated after B's lookup.
  mark_t restore_mark;
  index_t restore_index;
  logic restore_stale;
  logic restore_found;
  logic restore_sync;
  logic restore_keep;
  logic restore_rebase;
  count_t restore_count;
  step_e restore_step;
  logic [Entries-1:0] desync;

  assign restore_mark = mark_of(restore_ptr_i);
  assign restore_index = restore_meta_i.entry[IndexBits-1:0];
  assign restore_stale = !valid_q[restore_index] || (!in_sync_q[restore_index] &&
      mark_live_q[restore_index] && !younger(restore_mark, entry_q[restore_index].mark));
  assign restore_found = restore_valid_i && restore_meta_i.cp && !restore_stale;
  assign restore_sync = restore_found && restore_meta_i.in_sync;
  assign restore_keep = restore_found && !restore_meta_i.in_sync && !in_sync_q[restore_index];
  assign restore_rebase = restore_found && !restore_meta_i.in_sync && in_sync_q[restore_index] &&
      (restore_meta_i.exit_seen || entry_q[restore_index].since != SinceUnknown);

  // An out-of-sync checkpoint of an entry that has resynced since counts from the marker that
  // the resync retired, so the committed count of that moment is added back
  assign restore_count = (restore_rebase && !restore_meta_i.exit_seen) ? count_add(
      entry_q[restore_index].committed - count_t'(entry_q[restore_index].since),
      restore_meta_i.spec
  ) : restore_meta_i.spec;
  assign restore_step = (restore_meta_i.hit && !restore_empty_i) ? block_step(
      entry_q[restore_index].offset,
      entry_q[restore_index].dir,
      restore_end_i,
      restore_taken_i
  ) : StepNone;

  // Commit training of the retiring block's executed conditional branches
  tag_t update_tag;
  sq_loop_meta_t update_meta;
  mark_t retire_mark;
  logic [1:0] executed;
  sq_br_slot_t loop_slot;
  logic [1:0] loop_branch;
  logic loop_outcome;
  logic loop_held;
  logic useful_train;
  logic useful_right;
  logic [1:0][Entries-1:0] train_hit;
  logic [Entries-1:0] trained;
  logic [1:0] tage_taken;
  logic [1:0] alloc_want;
  logic alloc_branch;
  logic [Entries-1:0] free_entry;
  logic alloc_valid;
  logic age_decay;
  index_t alloc_index;
  logic youngest_retires;

  assign update_tag  = packet_tag(update_i.pc[VaddrBits-1:PacketBits]);
  assign update_meta = update_i.meta.loop;
  assign retire_mark = mark_of(retire_ptr_i);

  for (genvar c = 0; c < 2; c++) begin : g_branch
    assign executed[c] = update_i.valid && update_i.pd.cfi[c].valid &&
        (update_i.pd.cfi[c].kind == SqCfiBranch) &&
        (update_i.pd.cfi[c].offset <= update_i.end_offset);
    for (genvar i = 0; i < Entries; i++) begin : g_train_hit
      assign train_hit[c][i] = executed[c] && valid_q[i] && (entry_q[i].tag == update_tag) &&
          (entry_q[i].offset == update_i.pd.cfi[c].offset[SlotBits-1:0]);
    end

    // TAGE gave a direction only to a branch that its slot predicted at the same offset
    assign tage_taken[c] = update_i.pred_slots[c].valid &&
        (update_i.pred_slots[c].offset == update_i.pd.cfi[c].offset) &&
        update_i.meta.tage[c].taken;
    assign alloc_want[c] = executed[c] && (train_hit[c] == '0) &&
        (tage_taken[c] != update_i.br_taken[c]);

    // The branch that the block's loop prediction belongs to
    assign loop_branch[c] = executed[c] && update_meta.hit && loop_slot.valid &&
        (loop_slot.offset == update_i.pd.cfi[c].offset);

    assign perf_right_o[c] = loop_branch[c] && update_meta.used &&
        (update_meta.dir == update_i.br_taken[c]);
    assign perf_wrong_o[c] = loop_branch[c] && update_meta.used &&
        (update_meta.dir != update_i.br_taken[c]);
    assign perf_lost_o[c] = loop_branch[c] && update_meta.confident && !update_meta.in_sync;
  end

  assign trained = train_hit[0] | train_hit[1];

  // Prediction's branch, named by the packet and the bound slot's offset. The entry may have been
  // freed or taken by another branch while the block was in flight, and is charged only while it
  // still holds this branch.
  assign loop_slot = update_i.pred_slots[update_meta.slot];
  assign loop_outcome = loop_branch[0] ? update_i.br_taken[0] : update_i.br_taken[1];
  assign loop_held = (loop_branch[0] && train_hit[0][update_meta.entry[IndexBits-1:0]]) ||
      (loop_branch[1] && train_hit[1][update_meta.entry[IndexBits-1:0]]);

  // Usefulness moves only where the loop and the other predictors disagreed. The BPU fills in the
  // other predictors' direction of the bound slot.
  assign useful_train = update_meta.avail && (loop_branch != 2'b00) &&
      (update_meta.dir != update_meta.other_dir);
  assign useful_right = update_meta.dir == loop_outcome;

  always_comb begin
    useful_d = useful_q;
    if (useful_train && useful_right && useful_q != UsefulMax) useful_d = useful_q + 1'b1;
    if (useful_train && !useful_right && useful_q != UsefulMin) useful_d = useful_q - 1'b1;
  end

  // Allocation for the first mispredicted branch without an entry
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      free_entry[i] = (age_q[i] == '0) && !trained[i];
    end
  end

  assign alloc_branch = !alloc_want[0];
  assign alloc_valid = (alloc_want != 2'b00) && (free_entry != '0);
  assign age_decay = (alloc_want != 2'b00) && (free_entry == '0);
  assign alloc_index = first_set(free_entry);

  // Nothing younger than the retiring block is in flight
  assign youngest_retires = retire_valid_i && (mark_of(youngest_ptr_i) == retire_mark);

  // Next state, in the order restore, training, resync, allocation, advance
  logic [Entries-1:0] freed;
  logic [Entries-1:0] advanced;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      entry_t entry;
      logic valid;
      logic in_sync;
      logic mark_live;
      logic [LoopAgeBits-1:0] age;
      logic outcome;
      logic predicted;

      entry = entry_q[i];
      valid = valid_q[i];
      in_sync = in_sync_q[i];
      mark_live = mark_live_q[i];
      age = age_q[i];
      outcome = 1'b0;
      predicted = 1'b0;
      desync[i] = 1'b0;
      advanced[i] = 1'b0;

      // Restore
      if (restore_valid_i && valid) begin
        if ((restore_sync || restore_rebase) && index_t'(i) == restore_index) begin
          entry.spec = count_step(restore_count, restore_step);
          entry.mark = restore_mark;
          entry.exit_seen = 1'b0;
          in_sync = 1'b1;
          mark_live = 1'b1;
        end else if (restore_keep && index_t'(i) == restore_index) begin
          entry.spec = count_step(restore_meta_i.spec, restore_step);
          entry.exit_seen = restore_meta_i.exit_seen || (restore_step == StepExit);
        end else if (!in_sync || (mark_live && !younger(restore_mark, entry.mark))) begin
          desync[i] = in_sync;
          entry.spec = '0;
          entry.mark = restore_mark;
          entry.exit_seen = 1'b0;
          in_sync = 1'b0;
          mark_live = 1'b1;
        end
      end

      // Training
      if (trained[i]) begin
        outcome = train_hit[0][i] ? update_i.br_taken[0] : update_i.br_taken[1];
        predicted = loop_held && update_meta.avail &&
            (update_meta.entry[IndexBits-1:0] == index_t'(i));
        if (outcome == entry.dir) begin
          if (entry.committed == CountMax) valid = 1'b0;
          else entry.committed = entry.committed + 1'b1;
          if (entry.since != SinceUnknown) entry.since = entry.since + 1'b1;
        end else begin
          entry.since = SinceUnknown;
          if (entry.committed == '0) begin
            valid = 1'b0;
          end else if (entry.committed == entry.trip) begin
            if (entry.conf != ConfMax) entry.conf = entry.conf + 1'b1;
          end else begin
            entry.trip = entry.committed;
            entry.conf = '0;
          end
          entry.committed = '0;
        end
        if (predicted && update_meta.dir == outcome) begin
          if (update_meta.other_dir != outcome && age != AgeMax) begin
            age = age + 1'b1;
          end
        end else if (predicted) begin
          entry.conf = '0;
        end
        if (!valid) age = '0;
      end

      // Resync at the marker's retirement. The count then holds the advances of blocks still in
      // flight, so the youngest block becomes the mark: a restore of any of them must not leave
      // the advances of the squashed path in the count.
      if (retire_valid_i && valid && mark_live && entry.mark == retire_mark) begin
        mark_live = 1'b0;
        if (!in_sync) begin
          if (!entry.exit_seen) entry.spec = count_add(entry.committed, entry.spec);
          entry.since = '0;
          entry.exit_seen = 1'b0;
          entry.mark = mark_of(youngest_ptr_i);
          in_sync = 1'b1;
          mark_live = !youngest_retires;
        end
      end

      // With no advance in flight the count is the committed one. This also repairs a count that
      // missed a pass of a block whose BTB entry did not hold the branch.
      if (valid && in_sync && !mark_live) entry.spec = entry.committed;

      // Allocation, or aging when no entry is free
      if (alloc_valid && index_t'(i) == alloc_index) begin
        valid = 1'b1;
        entry.tag = update_tag;
        entry.offset = update_i.pd.cfi[alloc_branch].offset[SlotBits-1:0];
        entry.dir = !update_i.br_taken[alloc_branch];
        entry.trip = '0;
        entry.committed = '0;
        entry.spec = '0;
        entry.conf = '0;
        entry.exit_seen = 1'b0;
        entry.mark = mark_of(youngest_ptr_i);
        entry.since = SinceUnknown;
        age = AgeMax;
        in_sync = youngest_retires;
        mark_live = !youngest_retires;
      end else if (age_decay && age != '0) begin
        age = age - 1'b1;
      end

      // Advance
      if (advance_step[i] != StepNone && valid && !(alloc_valid && index_t'(i) == alloc_index)) begin
        advanced[i] = 1'b1;
        if (in_sync) begin
          entry.spec = count_step(entry.spec, advance_step[i]);
          entry.mark = advance_mark;
          mark_live = 1'b1;
        end else if (younger(advance_mark, entry.mark)) begin
          entry.spec = count_step(entry.spec, advance_step[i]);
          if (advance_step[i] == StepExit) entry.exit_seen = 1'b1;
        end
      end

      freed[i] = valid_q[i] && !valid;
      entry_d[i] = entry;
      valid_d[i] = valid;
      in_sync_d[i] = in_sync;
      mark_live_d[i] = mark_live;
      age_d[i] = age;
    end
  end

  assign perf_desync_o = (LoopEntryBits + 1)'($countones(desync));

  // Active entry: the restored checkpoint's, then the advance of the block's checkpointed entry
  // over that of the other
  logic [Entries-1:0] advanced_lead;
  logic [Entries-1:0] advanced_first;

  assign advanced_lead = checkpoint_hit ? (advanced & bound[checkpoint_slot]) : '0;
  assign advanced_first = (advanced_lead != '0) ? advanced_lead : advanced;

  always_comb begin
    active_valid_d = active_valid_q;
    active_index_d = active_index_q;
    if (restore_valid_i) begin
      active_valid_d = restore_found;
      active_index_d = restore_index;
    end
    if (freed[active_index_d] || (alloc_valid && alloc_index == active_index_d)) begin
      active_valid_d = 1'b0;
    end
    if (advanced != '0) begin
      active_valid_d = 1'b1;
      active_index_d = first_set(advanced_first);
    end
  end

  // The rest of the update and of the prediction belongs to other predictors
  logic unused_inputs;
  assign unused_inputs = ^{lookup_pc_i[0], advance_pred_i.slots, advance_pred_i.behind_taken,
                           advance_pred_i.behind_offset, restore_meta_i.slot,
                           restore_meta_i.confident, restore_meta_i.avail, restore_meta_i.used,
                           restore_meta_i.dir, restore_meta_i.other_dir,
                           update_i.pd.third, update_i.pd.cfi[0].target_lo,
                           update_i.pd.cfi[0].carry, update_i.pd.cfi[1].target_lo,
                           update_i.pd.cfi[1].carry, update_i.taken, update_i.target,
                           update_i.mispredict, loop_slot.kind, update_i.pred_slots[0].kind,
                           update_i.pred_slots[1].kind, update_i.meta.btb, update_i.meta.bim,
                           update_i.meta.ubtb, update_i.meta.ind, update_i.meta.sc,
                           update_i.meta.hist, update_i.meta.ras, update_meta.cp,
                           update_meta.spec, update_meta.exit_seen};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      in_sync_q <= '0;
      mark_live_q <= '0;
      age_q <= '0;
      active_valid_q <= 1'b0;
      active_index_q <= '0;
      useful_q <= UsefulReset;
    end else begin
      valid_q <= valid_d;
      in_sync_q <= in_sync_d;
      mark_live_q <= mark_live_d;
      age_q <= age_d;
      active_valid_q <= active_valid_d;
      active_index_q <= active_index_d;
      useful_q <= useful_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  // Assertions
  if (Entries > (1 << LoopEntryBits) || Entries < 2) begin : g_entries_check
    $error("sq_loop: the entry count does not fit the metadata");
  end

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {lookup_valid_i, advance_valid_i, restore_valid_i, retire_valid_i, update_i.valid}
  ))
  else $error("sq_loop: unknown control input");

  a_lookup_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> !$isunknown(
      {lookup_use_o, lookup_meta_o.hit}
  ))
  else $error("sq_loop: unknown lookup result");

  a_advance_looked_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_valid_i |-> lookup_valid_i)
  else $error("sq_loop: advance without a lookup");

  a_restore_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_valid_i |-> !advance_valid_i)
  else $error("sq_loop: a restore meets an advance");

  a_update_retires :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_i.valid |-> retire_valid_i)
  else $error("sq_loop: commit update without its retirement");

  a_use_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_use_o != 2'b00 |-> $onehot(lookup_use_o) && lookup_meta_o.hit && enable_i &&
      (useful_q >= 0) && lookup_meta_o.avail && lookup_meta_o.in_sync &&
      lookup_meta_o.confident &&
      lookup_use_o[lookup_meta_o.slot] && lookup_dir_o[lookup_meta_o.slot] == lookup_meta_o.dir)
  else $error("sq_loop: prediction without a confident, in-sync bound entry");

  a_out_of_sync_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_q & ~in_sync_q & ~mark_live_q) == '0)
  else $error("sq_loop: an out-of-sync entry has no live marker");

  a_active_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_valid_q |-> valid_q[active_index_q])
  else $error("sq_loop: the active entry is free");

  a_one_loop_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {perf_right_o, perf_wrong_o, perf_lost_o}
  ))
  else $error("sq_loop: more than one loop event in one update");

  a_desync_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      perf_desync_o != '0 |-> restore_valid_i)
  else $error("sq_loop: entries left sync without a restore");

  for (genvar i = 0; i < Entries; i++) begin : g_entry_check
    // A resync with younger blocks in flight keeps a live mark, so that their restore is seen
    a_resync_mark_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_valid_i && valid_q[i] && !in_sync_q[i] && mark_live_q[i] &&
        entry_q[i].mark == retire_mark && !youngest_retires |=> mark_live_q[i])
    else $error("sq_loop: entry %0d resynced without a live mark", i);

    // A right prediction ages only the entry that still holds the predicted branch
    a_age_rise_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[i] && valid_d[i] && age_q[i] != AgeMax && age_d[i] == age_q[i] + 1'b1 |->
        loop_held && update_meta.entry[IndexBits-1:0] == index_t'(i))
    else $error("sq_loop: entry %0d aged by a prediction of another branch", i);

    a_free_entry_young :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_q[i] |-> age_q[i] == '0)
    else $error("sq_loop: free entry %0d has an age", i);

    // No marker is passed over by the retiring blocks
    a_marker_not_passed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_valid_i && valid_q[i] && mark_live_q[i] |->
        !younger(retire_mark, entry_q[i].mark))
    else $error("sq_loop: entry %0d kept a marker older than the retiring block", i);
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot_check
    a_one_entry_per_branch :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bound[s]))
    else $error("sq_loop: two entries bound to slot %0d", s);
  end

  for (genvar c = 0; c < 2; c++) begin : g_branch_check
    a_one_entry_trained :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(train_hit[c]))
    else $error("sq_loop: two entries hold branch %0d", c);
  end

endmodule
