// Loop predictor. Entries in flops are matched by the block PC in S1, which gives each halfword of
// the packet its entry and prediction, and S2 binds them to the block's slots by a select on the
// registered slot offsets. A confident, in-sync entry predicts the exit when its speculative count
// reaches the trip count. The count advances in S2 and is put back at a redirect from the block's
// checkpoint of two entries, and an entry that lost track waits for its marker block to retire.
module sq_loop
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // S1 lookup by the block PC alone, one result per halfword of the packet
    input  logic                              lookup_valid_i,
    input  sq_vaddr_t                         lookup_pc_i,
    output logic      [Cfg.FetchBytes/2-1:0] lookup_use_o,
    output logic      [Cfg.FetchBytes/2-1:0] lookup_conf_o,
    output logic      [Cfg.FetchBytes/2-1:0] lookup_dir_o,

    // S1 block moves to S2
    input logic stage_i,

    // S2 block: final prediction, advance and metadata. forward_valid_i is the S2 block before
    // this cycle's redirects, for the S1 forward alone.
    input  logic          forward_valid_i,
    input  logic          advance_valid_i,
    input  sq_ftq_ptr_t   s2_ptr_i,
    input  sq_pred_t      s2_pred_i,
    output sq_loop_meta_t s2_meta_o,

    // Redirect restore of block B, in the cycle the FTQ returns its checkpoint
    input logic          restore_valid_i,
    input sq_ftq_ptr_t   restore_ptr_i,
    input sq_loop_meta_t restore_meta_i,
    input sq_vaddr_t     restore_pc_i,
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
  typedef logic signed [UsefulBits-1:0] useful_t;

  localparam count_t CountMax = '1;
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
  } entry_t;

  // Entry number with a valid bit, for the recent list and the checkpoint's candidates
  typedef struct packed {
    logic valid;
    index_t index;
  } pick_t;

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

  // First two of four distinct candidates, the confident ones first, each group in list order
  function automatic pick_t [1:0] pick_two(input pick_t [3:0] candidate, input logic [3:0] conf);
    pick_t [1:0] picked;
    logic [1:0] taken;
    picked = '0;
    taken  = '0;
    for (int group = 0; group < 2; group++) begin
      for (int c = 0; c < 4; c++) begin
        if (candidate[c].valid && (conf[c] == (group == 0)) && taken != 2'd2) begin
          picked[taken[0]] = candidate[c];
          taken = taken + 1'b1;
        end
      end
    end
    return picked;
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
  logic [Entries-1:0] clean_q;
  logic [Entries-1:0] clean_d;
  logic [Entries-1:0][LoopAgeBits-1:0] age_q;
  logic [Entries-1:0][LoopAgeBits-1:0] age_d;

  // Two most recently advanced entries, and the loop predictor's record against TAGE and the
  // corrector
  pick_t [1:0] recent_q;
  pick_t [1:0] recent_d;
  pick_t [1:0] recent;
  logic [Entries-1:0] recent_mask_q;
  logic [Entries-1:0] recent_mask_d;
  useful_t useful_q;
  useful_t useful_d;

  logic [Entries-1:0] confident;
  logic [Entries-1:0] predicts;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      confident[i] = entry_q[i].conf == ConfMax;
      predicts[i]  = in_sync_q[i] && confident[i];
    end
  end

  // The entries that the last cycle freed or allocated leave the list one cycle late, which keeps
  // the commit training off the path into recent_q. Every reader takes this masked list.
  always_comb begin
    recent = recent_q;
    for (int r = 0; r < 2; r++) begin
      if (recent_mask_q[recent_q[r].index]) recent[r].valid = 1'b0;
    end
  end

  // S2 binding: the registered halfword results, selected by the final prediction's slots
  logic [Halfwords-1:0] s2_hit_q;
  logic [Halfwords-1:0] s2_conf_q;
  logic [Halfwords-1:0] s2_avail_q;
  logic [Halfwords-1:0] s2_dir_q;
  index_t [Halfwords-1:0] s2_index_q;
  logic s2_use_q;

  logic [1:0] s2_ok;
  slot_offset_t [1:0] s2_offset;
  logic [1:0] own_hit;
  index_t [1:0] own_index;
  logic [1:0] own_conf;
  logic [1:0] own_avail;
  logic [1:0] own_dir;
  logic [1:0][Entries-1:0] bound;
  logic lead;

  for (genvar p = 0; p < 2; p++) begin : g_own
    assign s2_ok[p] = s2_pred_i.slots[p].valid && (s2_pred_i.slots[p].kind == SqCfiBranch) &&
        ((s2_pred_i.slots[p].offset & OutsideMask) == '0);
    assign s2_offset[p] = s2_pred_i.slots[p].offset[SlotBits-1:0];
    assign own_hit[p] = s2_ok[p] && s2_hit_q[s2_offset[p]];
    assign own_index[p] = s2_index_q[s2_offset[p]];
    assign own_conf[p] = own_hit[p] && s2_conf_q[s2_offset[p]];
    assign own_avail[p] = own_hit[p] && s2_avail_q[s2_offset[p]];
    assign own_dir[p] = s2_dir_q[s2_offset[p]];
    for (genvar i = 0; i < Entries; i++) begin : g_bound
      assign bound[p][i] = own_hit[p] && (own_index[p] == index_t'(i));
    end
  end

  // A confident entry on slot 0 leads over one on slot 1
  assign lead = !own_conf[0] && own_conf[1];

  // Advance of the S2 block by its final prediction
  step_e [Entries-1:0] bound_step;
  step_e [Entries-1:0] forward_step;
  step_e [Entries-1:0] advance_step;
  mark_t advance_mark;

  assign advance_mark = mark_of(s2_ptr_i);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      bound_step[i] = StepNone;
      if (bound[0][i] || bound[1][i]) begin
        bound_step[i] = block_step(
            entry_q[i].offset, entry_q[i].dir, s2_pred_i.end_offset, s2_pred_i.taken
        );
      end
      forward_step[i] = forward_valid_i ? bound_step[i] : StepNone;
      advance_step[i] = advance_valid_i ? bound_step[i] : StepNone;
    end
  end

  // Checkpoint: own entries, leading slot first, then the recent ones, confident ones first
  pick_t [3:0] cp_candidate;
  logic [3:0] cp_candidate_conf;
  pick_t [1:0] cp_pick;

  always_comb begin
    cp_candidate[0] = '{valid: own_hit[lead] && valid_q[own_index[lead]], index: own_index[lead]};
    cp_candidate[1] = '{
        valid: own_hit[!lead] && valid_q[own_index[!lead]],
        index: own_index[!lead]
    };
    for (int r = 0; r < 2; r++) begin
      cp_candidate[2+r] = recent[r];
      if (bound[0][recent[r].index] || bound[1][recent[r].index]) begin
        cp_candidate[2+r].valid = 1'b0;
      end
    end
    for (int c = 0; c < 4; c++) cp_candidate_conf[c] = confident[cp_candidate[c].index];
  end

  assign cp_pick = pick_two(cp_candidate, cp_candidate_conf);

  always_comb begin
    s2_meta_o = '0;
    s2_meta_o.hit = own_hit;
    for (int p = 0; p < 2; p++) begin
      if (own_hit[p]) s2_meta_o.entry[p] = LoopEntryBits'(own_index[p]);
    end
    s2_meta_o.slot = lead;
    s2_meta_o.confident = own_conf[lead];
    s2_meta_o.avail = own_avail[lead];
    s2_meta_o.used = own_avail[lead] && s2_use_q;
    s2_meta_o.dir = own_avail[lead] && own_dir[lead];
    for (int k = 0; k < 2; k++) begin
      if (cp_pick[k].valid) begin
        s2_meta_o.cp[k].valid = 1'b1;
        s2_meta_o.cp[k].entry = LoopEntryBits'(cp_pick[k].index);
        s2_meta_o.cp[k].spec = entry_q[cp_pick[k].index].spec;
        s2_meta_o.cp[k].in_sync = in_sync_q[cp_pick[k].index];
        s2_meta_o.cp[k].exit_seen = entry_q[cp_pick[k].index].exit_seen;
      end
    end
  end

  // S1 lookup. The direction takes this cycle's S2 advance, so that loop blocks in consecutive
  // cycles count every iteration. The forward leaves out the redirects that cancel the advance,
  // because they arrive late and squash the S1 block as well, whose results are then dropped.
  sq_hw_t lookup_start;
  tag_t lookup_tag;
  logic [Entries-1:0] tag_hit;
  logic [Entries-1:0] forward_dir;
  logic [Halfwords-1:0] hw_hit;
  logic [Halfwords-1:0] hw_conf;
  logic [Halfwords-1:0] hw_avail;
  logic [Halfwords-1:0] hw_dir;
  index_t [Halfwords-1:0] hw_index;
  logic [Halfwords-1:0][Entries-1:0] hw_match;
  logic lookup_enable;

  assign lookup_start = sq_hw_t'(lookup_pc_i[PacketBits-1:1]);
  assign lookup_tag = packet_tag(lookup_pc_i[VaddrBits-1:PacketBits]);
  assign lookup_enable = enable_i && (useful_q >= 0);

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      count_t forward_count;
      tag_hit[i] = valid_q[i] && (entry_q[i].tag == lookup_tag);
      forward_count = count_step(entry_q[i].spec, forward_step[i]);
      forward_dir[i] = (forward_count == entry_q[i].trip) ? !entry_q[i].dir : entry_q[i].dir;
    end
  end

  always_comb begin
    for (int h = 0; h < Halfwords; h++) begin
      hw_index[h] = '0;
      for (int i = 0; i < Entries; i++) begin
        hw_match[h][i] = tag_hit[i] && (entry_q[i].offset == slot_offset_t'(h)) &&
            (sq_hw_t'(h) >= lookup_start);
        if (hw_match[h][i]) hw_index[h] = hw_index[h] | index_t'(i);
      end
      hw_hit[h]   = hw_match[h] != '0;
      hw_conf[h]  = (hw_match[h] & confident) != '0;
      hw_avail[h] = (hw_match[h] & predicts) != '0;
      hw_dir[h]   = (hw_match[h] & predicts & forward_dir) != '0;
    end
  end

  assign lookup_use_o  = lookup_enable ? hw_avail : '0;
  assign lookup_conf_o = hw_conf;
  assign lookup_dir_o  = hw_dir;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_hit_q   <= '0;
      s2_conf_q  <= '0;
      s2_avail_q <= '0;
      s2_use_q   <= 1'b0;
    end else if (stage_i) begin
      s2_hit_q   <= hw_hit;
      s2_conf_q  <= hw_conf;
      s2_avail_q <= hw_avail;
      s2_use_q   <= lookup_enable;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_i) begin
      s2_index_q <= hw_index;
      s2_dir_q   <= hw_dir;
    end
  end

  // Restore of block B. Its step reaches its own entries and the entry of the branch at the
  // redirect's offset, found by address.
  mark_t restore_mark;
  tag_t restore_tag;
  logic [1:0][Entries-1:0] record_hot;
  logic [1:0] record_valid;
  logic [1:0] record_clean;
  logic [1:0] record_kept;
  count_t [1:0] record_committed;
  count_t [1:0] record_spec;
  logic [Entries-1:0] restore_saved;
  logic [Entries-1:0] restore_stepped;
  count_t [Entries-1:0] restore_spec;
  step_e [Entries-1:0] restore_step;

  assign restore_mark = mark_of(restore_ptr_i);
  assign restore_tag  = packet_tag(restore_pc_i[VaddrBits-1:PacketBits]);

  // Records. An entry saved out of sync that has resynced since and trained nothing after it
  // takes its committed count plus the saved one. The entry's terms are picked by a one-hot select
  // and each record has one adder, because the record arrives late from the FTQ's SRAM.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      count_t committed;
      for (int i = 0; i < Entries; i++) begin
        record_hot[k][i] = restore_meta_i.cp[k].valid &&
            restore_meta_i.cp[k].entry[IndexBits-1:0] == index_t'(i);
      end
      record_valid[k] = (record_hot[k] & valid_q) != '0;
      record_clean[k] = (record_hot[k] & in_sync_q & clean_q) != '0;
      record_committed[k] = '0;
      for (int i = 0; i < Entries; i++) begin
        if (record_hot[k][i]) record_committed[k] = record_committed[k] | entry_q[i].committed;
      end
      committed = (restore_meta_i.cp[k].in_sync || restore_meta_i.cp[k].exit_seen) ? '0 :
          record_committed[k];
      record_spec[k] = count_add(committed, restore_meta_i.cp[k].spec);
      record_kept[k] = restore_meta_i.cp[k].in_sync || record_clean[k];
    end
  end

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      restore_saved[i] = 1'b0;
      restore_spec[i]  = record_spec[1];
      for (int k = 1; k >= 0; k--) begin
        if (record_hot[k][i] && record_kept[k]) begin
          restore_saved[i] = 1'b1;
          restore_spec[i]  = record_spec[k];
        end
      end
      restore_stepped[i] = valid_q[i] && (entry_q[i].tag == restore_tag) &&
          (sq_hw_t'(entry_q[i].offset) == restore_end_i);
      for (int p = 0; p < 2; p++) begin
        if (restore_meta_i.hit[p] && restore_meta_i.entry[p][IndexBits-1:0] == index_t'(i)) begin
          restore_stepped[i] = 1'b1;
        end
      end
      restore_step[i] = (restore_stepped[i] && !restore_empty_i) ? block_step(
          entry_q[i].offset, entry_q[i].dir, restore_end_i, restore_taken_i
      ) : StepNone;
    end
  end

  // Commit training of the retiring block's executed conditional branches
  tag_t update_tag;
  sq_loop_meta_t update_meta;
  index_t update_entry;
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
  logic [Entries-1:0] alloc_hot;
  logic youngest_retires;

  assign update_tag = packet_tag(update_i.pc[VaddrBits-1:PacketBits]);
  assign update_meta = update_i.meta.loop;
  assign update_entry = update_meta.entry[update_meta.slot][IndexBits-1:0];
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
    assign loop_branch[c] = executed[c] && update_meta.hit[update_meta.slot] && loop_slot.valid &&
        (loop_slot.offset == update_i.pd.cfi[c].offset);

    assign perf_right_o[c] = loop_branch[c] && update_meta.used &&
        (update_meta.dir == update_i.br_taken[c]);
    assign perf_wrong_o[c] = loop_branch[c] && update_meta.used &&
        (update_meta.dir != update_i.br_taken[c]);
    assign perf_lost_o[c] = loop_branch[c] && update_meta.confident && !update_meta.avail;
  end

  assign trained = train_hit[0] | train_hit[1];

  // Prediction's branch, named by the packet and the leading slot's offset. The entry may have
  // been freed or taken by another branch while the block was in flight, and is charged only
  // while it still holds this branch.
  assign loop_slot = update_i.pred_slots[update_meta.slot];
  assign loop_outcome = loop_branch[0] ? update_i.br_taken[0] : update_i.br_taken[1];
  assign loop_held = (loop_branch[0] && train_hit[0][update_entry]) ||
      (loop_branch[1] && train_hit[1][update_entry]);

  // Usefulness moves only where the loop and the other predictors disagreed. The BPU fills in the
  // other predictors' direction of the leading slot.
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

  // The same first free entry as a one-hot vector, for the entries' next state
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      alloc_hot[i] = free_entry[i];
      for (int j = 0; j < i; j++) begin
        if (free_entry[j]) alloc_hot[i] = 1'b0;
      end
    end
  end

  // Nothing younger than the retiring block is in flight
  assign youngest_retires = retire_valid_i && (mark_of(youngest_ptr_i) == retire_mark);

  // Next state, in the order restore, training, resync, allocation, advance. A restore never
  // meets an advance, so the state is formed twice, with the restore and with the advance, and
  // restore_valid_i picks one. The late checkpoint and the late S2 slots then meet only there.
  logic [Entries-1:0] freed;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      entry_t entry;
      logic valid;
      logic in_sync;
      logic mark_live;
      logic clean;
      logic [LoopAgeBits-1:0] age;
      logic outcome;
      logic predicted;
      count_t sum_kept;
      count_t sum_continued;
      count_t resync_sum;
      entry_t [1:0] pass_entry;
      logic [1:0] pass_valid;
      logic [1:0] pass_in_sync;
      logic [1:0] pass_mark_live;
      logic [1:0] pass_clean;
      logic [1:0][LoopAgeBits-1:0] pass_age;

      for (int pass = 0; pass < 2; pass++) begin
        entry = entry_q[i];
        valid = valid_q[i];
        in_sync = in_sync_q[i];
        mark_live = mark_live_q[i];
        clean = clean_q[i];
        age = age_q[i];
        outcome = 1'b0;
        predicted = 1'b0;

        // Restore
        if (pass == 1 && valid) begin
          if (restore_saved[i]) begin
            entry.spec = count_step(restore_spec[i], restore_step[i]);
            entry.mark = restore_mark;
            entry.exit_seen = 1'b0;
            in_sync = 1'b1;
            mark_live = 1'b1;
          end else if (!in_sync || (mark_live && !younger(restore_mark, entry.mark))) begin
            entry.spec = '0;
            entry.mark = restore_mark;
            entry.exit_seen = 1'b0;
            in_sync = 1'b0;
            mark_live = 1'b1;
          end else begin
            entry.spec = count_step(entry.spec, restore_step[i]);
          end
        end

        // The resync sum for each outcome of the training is formed ahead of it, to keep the
        // commit update off the adder
        sum_kept = count_add(entry.committed, entry.spec);
        sum_continued = count_add(count_step(entry.committed, StepContinue), entry.spec);
        resync_sum = sum_kept;

        // Training
        if (trained[i]) begin
          clean = 1'b0;
          outcome = train_hit[0][i] ? update_i.br_taken[0] : update_i.br_taken[1];
          predicted = loop_held && update_meta.avail && (update_entry == index_t'(i));
          if (outcome == entry.dir) begin
            if (entry.committed == CountMax) begin
              valid = 1'b0;
            end else begin
              entry.committed = entry.committed + 1'b1;
              resync_sum = sum_continued;
            end
          end else begin
            if (entry.committed == '0) begin
              valid = 1'b0;
            end else if (entry.committed == entry.trip) begin
              if (entry.conf != ConfMax) entry.conf = entry.conf + 1'b1;
            end else begin
              entry.trip = entry.committed;
              entry.conf = '0;
            end
            entry.committed = '0;
            resync_sum = entry.spec;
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
            if (!entry.exit_seen) entry.spec = resync_sum;
            entry.exit_seen = 1'b0;
            entry.mark = mark_of(youngest_ptr_i);
            in_sync = 1'b1;
            mark_live = !youngest_retires;
            clean = 1'b1;
          end
        end

        // With no advance in flight the count is the committed one. This also repairs a count that
        // missed a pass of a block whose BTB entry did not hold the branch.
        if (valid && in_sync && !mark_live) entry.spec = entry.committed;

        // Allocation, or aging when no entry is free
        if (alloc_valid && alloc_hot[i]) begin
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
          age = AgeMax;
          clean = 1'b0;
          in_sync = youngest_retires;
          mark_live = !youngest_retires;
        end else if (age_decay && age != '0) begin
          age = age - 1'b1;
        end

        // Advance
        if (pass == 0 && advance_step[i] != StepNone && valid &&
            !(alloc_valid && alloc_hot[i])) begin
          if (in_sync) begin
            entry.spec = count_step(entry.spec, advance_step[i]);
            entry.mark = advance_mark;
            mark_live = 1'b1;
          end else if (younger(advance_mark, entry.mark)) begin
            entry.spec = count_step(entry.spec, advance_step[i]);
            if (advance_step[i] == StepExit) entry.exit_seen = 1'b1;
          end
        end

        pass_entry[pass] = entry;
        pass_valid[pass] = valid;
        pass_in_sync[pass] = in_sync;
        pass_mark_live[pass] = mark_live;
        pass_clean[pass] = clean;
        pass_age[pass] = age;
      end

      entry_d[i] = pass_entry[restore_valid_i];
      valid_d[i] = pass_valid[restore_valid_i];
      in_sync_d[i] = pass_in_sync[restore_valid_i];
      mark_live_d[i] = pass_mark_live[restore_valid_i];
      clean_d[i] = pass_clean[restore_valid_i];
      age_d[i] = pass_age[restore_valid_i];
      freed[i] = valid_q[i] && !valid_d[i];
    end
  end

  // Entries that the restore takes out of sync: those in sync with a live mark no younger than
  // B, less the ones that a record keeps. We count the first group from the flops and take off
  // the records' entries last, because the records arrive late.
  logic [Entries-1:0] desync_reach;
  logic [1:0] record_desync;
  logic records_same;
  logic [LoopEntryBits:0] reach_count;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      desync_reach[i] = valid_q[i] && in_sync_q[i] && mark_live_q[i] &&
          !younger(restore_mark, entry_q[i].mark);
    end
    for (int k = 0; k < 2; k++) begin
      index_t index;
      index = restore_meta_i.cp[k].entry[IndexBits-1:0];
      record_desync[k] = restore_meta_i.cp[k].valid && desync_reach[index] &&
          (restore_meta_i.cp[k].in_sync || clean_q[index]);
    end
  end

  assign records_same = restore_meta_i.cp[0].entry[IndexBits-1:0] ==
      restore_meta_i.cp[1].entry[IndexBits-1:0];
  assign reach_count = (LoopEntryBits + 1)'($countones(desync_reach));

  always_comb begin
    perf_desync_o = '0;
    if (restore_valid_i) begin
      perf_desync_o = reach_count;
      if (record_desync != 2'b00) perf_desync_o = reach_count - 1'b1;
      if (record_desync == 2'b11 && !records_same) begin
        perf_desync_o = reach_count - (LoopEntryBits + 1)'(2);
      end
    end
  end

  // Recent entries: the restored records at a restore, else the advanced entries ahead of the old
  // list, confident ones first. An entry counts as advanced by the state at the start of the cycle.
  // A resync in this cycle gives the same answer, because the S2 block is younger than the
  // retiring marker. The entries freed or allocated now go through recent_mask_q.
  logic [Entries-1:0] advanced;
  pick_t [3:0] recent_candidate;
  logic [3:0] recent_candidate_conf;
  pick_t [1:0] restored;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      advanced[i] = advance_step[i] != StepNone && valid_q[i] &&
          (in_sync_q[i] || younger(advance_mark, entry_q[i].mark));
    end
  end

  always_comb begin
    recent_candidate[0] = '{valid: own_hit[lead] && advanced[own_index[lead]], index: own_index[lead]};
    recent_candidate[1] = '{
        valid: own_hit[!lead] && advanced[own_index[!lead]],
        index: own_index[!lead]
    };
    for (int r = 0; r < 2; r++) begin
      recent_candidate[2+r] = recent[r];
      if ((recent_candidate[0].valid && recent_candidate[0].index == recent[r].index) ||
          (recent_candidate[1].valid && recent_candidate[1].index == recent[r].index)) begin
        recent_candidate[2+r].valid = 1'b0;
      end
    end
    for (int c = 0; c < 4; c++) recent_candidate_conf[c] = confident[recent_candidate[c].index];
  end

  always_comb begin
    restored = '0;
    for (int k = 1; k >= 0; k--) begin
      if (record_valid[k] && record_kept[k]) begin
        restored[1] = restored[0];
        restored[0] = '{valid: 1'b1, index: restore_meta_i.cp[k].entry[IndexBits-1:0]};
      end
    end
  end

  always_comb begin
    recent_d = recent;
    if (restore_valid_i) recent_d = restored;
    else if (advanced != '0) recent_d = pick_two(recent_candidate, recent_candidate_conf);
  end

  always_comb begin
    recent_mask_d = freed;
    if (alloc_valid) recent_mask_d = recent_mask_d | alloc_hot;
  end

  // The rest of the update and of the prediction belongs to other predictors
  logic unused_inputs;
  assign unused_inputs = ^{lookup_pc_i[0], restore_pc_i[PacketBits-1:0], s2_pred_i.behind_taken,
                           s2_pred_i.behind_offset, restore_meta_i.slot,
                           restore_meta_i.confident, restore_meta_i.avail, restore_meta_i.used,
                           restore_meta_i.dir, restore_meta_i.other_dir,
                           update_i.pd.third, update_i.pd.cfi[0].target_lo,
                           update_i.pd.cfi[0].carry, update_i.pd.cfi[1].target_lo,
                           update_i.pd.cfi[1].carry, update_i.taken, update_i.target,
                           update_i.mispredict, loop_slot.kind, update_i.pred_slots[0].kind,
                           update_i.pred_slots[1].kind, update_i.meta.btb, update_i.meta.bim,
                           update_i.meta.ubtb, update_i.meta.ind, update_i.meta.sc,
                           update_i.meta.hist, update_i.meta.ras, update_meta.cp,
                           update_meta.entry, update_meta.hit};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      in_sync_q <= '0;
      mark_live_q <= '0;
      clean_q <= '0;
      age_q <= '0;
      recent_q <= '0;
      recent_mask_q <= '0;
      useful_q <= UsefulReset;
    end else begin
      valid_q <= valid_d;
      in_sync_q <= in_sync_d;
      mark_live_q <= mark_live_d;
      clean_q <= clean_d;
      age_q <= age_d;
      recent_q <= recent_d;
      recent_mask_q <= recent_mask_d;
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
      {lookup_valid_i, stage_i, advance_valid_i, restore_valid_i, retire_valid_i, update_i.valid}
  ))
  else $error("sq_loop: unknown control input");

  a_lookup_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> !$isunknown(
      {lookup_use_o, lookup_conf_o, lookup_dir_o}
  ))
  else $error("sq_loop: unknown lookup result");

  a_stage_looked_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_i |-> lookup_valid_i)
  else $error("sq_loop: a block moved to S2 without a lookup");

  // Every block spends exactly one cycle in S2, so an advance follows its own lookup
  a_advance_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_valid_i |-> $past(stage_i))
  else $error("sq_loop: advance of a block that was not looked up in the cycle before");

  a_restore_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_valid_i |-> !advance_valid_i && !stage_i)
  else $error("sq_loop: a restore meets an advance");

  a_update_retires :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_i.valid |-> retire_valid_i)
  else $error("sq_loop: commit update without its retirement");

  a_use_predicts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lookup_use_o & ~(hw_conf & hw_hit)) == '0 && (lookup_use_o == '0 || lookup_enable))
  else $error("sq_loop: prediction without a confident entry");

  a_meta_used_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_valid_i && s2_meta_o.used |-> s2_meta_o.hit[s2_meta_o.slot] &&
      s2_meta_o.confident && s2_meta_o.avail && s2_use_q)
  else $error("sq_loop: metadata uses a prediction without a confident, in-sync bound entry");

  a_slots_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_valid_i |-> (bound[0] & bound[1]) == '0)
  else $error("sq_loop: both slots bound to one entry");

  a_checkpoint_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance_valid_i && s2_meta_o.cp[0].valid && s2_meta_o.cp[1].valid |->
      s2_meta_o.cp[0].entry != s2_meta_o.cp[1].entry)
  else $error("sq_loop: the checkpoint holds one entry twice");

  // A confident own entry is never left out for a recent one that is not
  a_checkpoint_own_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cp_candidate[0].valid && cp_candidate_conf[0] |->
      s2_meta_o.cp[0].valid && s2_meta_o.cp[0].entry == LoopEntryBits'(cp_candidate[0].index))
  else $error("sq_loop: the leading confident entry is not first in the checkpoint");

  a_out_of_sync_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_q & ~in_sync_q & ~mark_live_q) == '0)
  else $error("sq_loop: an out-of-sync entry has no live marker");

  a_one_loop_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {perf_right_o, perf_wrong_o, perf_lost_o}
  ))
  else $error("sq_loop: more than one loop event in one update");

  a_desync_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      perf_desync_o != '0 |-> restore_valid_i)
  else $error("sq_loop: entries left sync without a restore");

  for (genvar r = 0; r < 2; r++) begin : g_recent_check
    a_recent_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        recent[r].valid |-> valid_q[recent[r].index])
    else $error("sq_loop: recent entry %0d is free", r);
  end

  a_recent_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recent[0].valid && recent[1].valid |-> recent[0].index != recent[1].index)
  else $error("sq_loop: the recent list holds one entry twice");

  for (genvar h = 0; h < Halfwords; h++) begin : g_halfword_check
    a_one_entry_per_halfword :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hw_match[h]))
    else $error("sq_loop: two entries match halfword %0d", h);
  end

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
        loop_held && update_entry == index_t'(i))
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

    // S2's select gives what a compare of the registered slot offsets with the entries that
    // matched the packet in S1 gives, for an entry that nothing wrote in between
    for (genvar p = 0; p < 2; p++) begin : g_select_check
      a_select_is_compare :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          advance_valid_i && s2_ok[p] && $past(valid_q[i] && valid_d[i]) &&
          !$past(alloc_valid && alloc_index == index_t'(i)) |->
          bound[p][i] == ($past(
              tag_hit[i] && (sq_hw_t'(entry_q[i].offset) >= lookup_start)
          ) && (entry_q[i].offset == s2_offset[p])))
      else $error("sq_loop: slot %0d select differs from the compare for entry %0d", p, i);
    end

    // A restore puts every entry that a record keeps back in sync, with B as its mark
    a_restore_saved_in_sync :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        restore_valid_i && valid_q[i] && restore_saved[i] |=>
        !valid_q[i] || in_sync_q[i] || $past(alloc_valid && alloc_index == index_t'(i)))
    else $error("sq_loop: entry %0d kept by its record left out of sync by its restore", i);

    // Every restart of the count at a restore clears exit-seen
    a_restore_restart_clears :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        restore_valid_i && valid_q[i] && !in_sync_d[i] |-> !entry_d[i].exit_seen)
    else $error("sq_loop: entry %0d restarted its count with exit-seen set", i);
  end

endmodule
