// Indirect-target predictor: IndTables tagged tables of full targets, each indexed and tagged
// from the block address and the folds of the TAGE table it is bound to. A prediction reads every
// table in S0, and in S1 the longest table with a valid matching entry gives the target. A
// committed block whose taken end is Ind or IndCall trains the provider and, when the predicted
// target was wrong, allocates one entry above it, both as plain writes built from the metadata.
// The committed target waits in a small store shared by the tables' queues, so that a queue entry
// holds a slot number instead of a full target.
module sq_ind
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Prediction read (S0), made when requested and not killed, and response (S1)
    input  logic         req_valid_i,
    input  logic         req_kill_i,
    input  sq_vaddr_t    req_pc_i,
    input  sq_hist_cp_t  req_hist_i,
    output logic         resp_valid_o,
    output logic         resp_hit_o,
    output sq_vaddr_t    resp_target_o,
    output sq_ind_meta_t resp_meta_o,

    // Commit update
    input  sq_pred_update_t update_i,
    output logic            drop_o,
    output logic            busy_o,
    output logic            aged_o
);

  localparam int unsigned IndexBits = $clog2(Cfg.IndirectEntries);
  localparam int unsigned TargetBits = VaddrBits - 1;
  localparam logic [IndCtrBits-1:0] CtrMax = '1;
  localparam int unsigned Slots = Cfg.UpdQueueDepth;
  localparam int unsigned SlotBits = $clog2(Slots);

  typedef struct packed {
    logic [IndexBits-1:0]  index;
    logic [IndTagBits-1:0] tag;
  } ind_hash_t;

  // XOR of the IndexBits-wide and IndTagBits-wide chunks of a value
  function automatic logic [IndexBits-1:0] fold_index(input logic [TargetBits-1:0] value);
    logic [IndexBits-1:0] result;
    result = '0;
    for (int unsigned bit_index = 0; bit_index < TargetBits; bit_index++) begin
      result[bit_index%IndexBits] = result[bit_index%IndexBits] ^ value[bit_index];
    end
    return result;
  endfunction

  function automatic logic [IndTagBits-1:0] fold_tag(input logic [TargetBits-1:0] value);
    logic [IndTagBits-1:0] result;
    result = '0;
    for (int unsigned bit_index = 0; bit_index < TargetBits; bit_index++) begin
      result[bit_index%IndTagBits] = result[bit_index%IndTagBits] ^ value[bit_index];
    end
    return result;
  endfunction

  // Index and tag of one table from the block address and the bound table's folds
  function automatic ind_hash_t ind_hash(input logic [TargetBits-1:0] address,
                                         input logic [MaxTageIdxBits-1:0] index_fold,
                                         input logic [TageTagBits-1:0] tag_fold);
    ind_hash_t result;
    result.index = fold_index(address) ^ fold_index(TargetBits'(index_fold));
    result.tag   = fold_tag(address >> IndexBits) ^ fold_tag(TargetBits'(tag_fold));
    return result;
  endfunction

  // S0 request
  logic [IndTables-1:0] table_busy;
  logic [IndTables-1:0] table_aged;
  logic req_go;

  assign busy_o = |table_busy;
  assign req_go = req_valid_i && enable_i && !busy_o;

  // Commit update: the taken end must be an indirect jump
  logic update_indirect;

  always_comb begin
    update_indirect = 1'b0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (update_i.pd.cfi[slot].valid && update_i.pd.cfi[slot].offset == update_i.end_offset &&
          (update_i.pd.cfi[slot].kind == SqCfiInd || update_i.pd.cfi[slot].kind == SqCfiIndCall)) begin
        update_indirect = 1'b1;
      end
    end
    update_indirect = update_indirect && update_i.valid && update_i.taken;
  end

  // Provider training and allocation, one write per table at most. The block's mispredict flag
  // stands for a wrong predicted target, because the metadata does not keep the target itself.
  // The FTQ sets it only for a redirect that changed the block's end, outcome or target, not for
  // a pre-decode repair of history or return stack alone.
  logic update_wrong;
  logic [IndTables-1:0] write_valid;
  logic [IndTables-1:0] write_target;
  logic [IndTables-1:0][IndCtrBits-1:0] write_ctr;

  assign update_wrong = update_i.mispredict;

  always_comb begin
    logic allocated;
    allocated = 1'b0;
    write_valid = '0;
    write_target = '0;
    write_ctr = '0;
    for (int unsigned table_index = 0; table_index < IndTables; table_index++) begin
      if (update_i.meta.ind.provider == 2'(table_index + 1)) begin
        if (!update_wrong) begin
          // Rewrite the target too, in case another block replaced the entry since the prediction
          write_valid[table_index] = update_i.meta.ind.ctr != CtrMax;
          write_target[table_index] = 1'b1;
          write_ctr[table_index] = update_i.meta.ind.ctr + 1'b1;
        end else if (update_i.meta.ind.ctr != '0) begin
          // Lower a confident counter and leave its target as stored
          write_valid[table_index] = 1'b1;
          write_ctr[table_index]   = update_i.meta.ind.ctr - 1'b1;
        end else begin
          write_valid[table_index]  = 1'b1;
          write_target[table_index] = 1'b1;
        end
      end else if (update_wrong && !allocated && update_i.meta.ind.provider <= 2'(table_index) &&
                   update_i.meta.ind.free[table_index]) begin
        allocated = 1'b1;
        write_valid[table_index] = 1'b1;
        write_target[table_index] = 1'b1;
      end
    end
    write_valid = update_indirect ? write_valid : '0;
  end

  // Target store. A slot is owned by every table whose queue took a write of its target, and is
  // freed when the last of them has written it. An update that needs a target and finds no free
  // slot is dropped like one that meets a full queue.
  logic [Slots-1:0][IndTables-1:0] slot_owner_q;
  logic [Slots-1:0][IndTables-1:0] slot_owner_d;
  logic [Slots-1:0][TargetBits-1:0] slot_target_q;
  logic [IndTables-1:0][Slots-1:0] slot_done;
  logic [IndTables-1:0][1:0][Slots-1:0] slot_done_kill;
  logic [SlotBits-1:0] slot_free;
  logic slot_found;
  logic slot_needed;
  logic slot_drop;
  logic [IndTables-1:0] push_valid;
  logic [IndTables-1:0] table_drop;
  logic [IndTables-1:0][1:0] table_drop_kill;
  logic [1:0][Slots-1:0][IndTables-1:0] slot_owner_kill;

  always_comb begin
    slot_free  = '0;
    slot_found = 1'b0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (slot_owner_q[slot] == '0) begin
        slot_free  = SlotBits'(slot);
        slot_found = 1'b1;
      end
    end
  end

  assign slot_needed = (write_valid & write_target) != '0;
  assign slot_drop   = slot_needed && !slot_found;
  assign push_valid  = write_valid & ~(write_target &{IndTables{!slot_found}});

  // Owners for either value of the kill
  always_comb begin
    for (int unsigned kill = 0; kill < 2; kill++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        for (int unsigned table_index = 0; table_index < IndTables; table_index++) begin
          slot_owner_kill[kill][slot][table_index] = slot_owner_q[slot][table_index] &&
              !slot_done_kill[table_index][kill][slot];
          if (slot_found && slot_free == SlotBits'(slot) && push_valid[table_index] &&
              write_target[table_index] && !table_drop_kill[table_index][kill]) begin
            slot_owner_kill[kill][slot][table_index] = 1'b1;
          end
        end
      end
    end
  end

  // Late kill last, because the back-end redirect arrives late
  assign slot_owner_d = req_kill_i ? slot_owner_kill[1] : slot_owner_kill[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_owner_q <= '0;
    end else begin
      slot_owner_q <= slot_owner_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_needed && slot_found) slot_target_q[slot_free] <= update_i.target[VaddrBits-1:1];
  end

  // Tables
  logic [IndTables-1:0] table_read;
  logic [IndTables-1:0] table_hit;
  logic [IndTables-1:0] table_free;
  logic [IndTables-1:0][IndCtrBits-1:0] table_ctr;
  logic [IndTables-1:0][TargetBits-1:0] table_target;

  for (genvar table_index = 0; table_index < IndTables; table_index++) begin : g_table
    localparam int unsigned FoldTable = int'(Cfg.IndHistTable[table_index]);
    ind_hash_t req_hash;
    ind_hash_t update_hash;

    assign req_hash = ind_hash(
        req_pc_i[VaddrBits-1:1], req_hist_i.idx[FoldTable], req_hist_i.tag0[FoldTable]
    );
    assign update_hash = ind_hash(
        update_i.pc[VaddrBits-1:1],
        update_i.meta.hist.idx[FoldTable],
        update_i.meta.hist.tag0[FoldTable]
    );

    sq_ind_table #(
        .Cfg(Cfg)
    ) u_table (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .req_valid_i        (req_go),
        .req_kill_i         (req_kill_i),
        .req_index_i        (req_hash.index),
        .req_tag_i          (req_hash.tag),
        .resp_read_o        (table_read[table_index]),
        .resp_hit_o         (table_hit[table_index]),
        .resp_free_o        (table_free[table_index]),
        .resp_ctr_o         (table_ctr[table_index]),
        .resp_target_o      (table_target[table_index]),
        .push_valid_i       (push_valid[table_index]),
        .push_index_i       (update_hash.index),
        .push_target_write_i(write_target[table_index]),
        .push_tag_i         (update_hash.tag),
        .push_ctr_i         (write_ctr[table_index]),
        .push_slot_i        (slot_free),
        .push_drop_o        (table_drop[table_index]),
        .push_drop_kill_o   (table_drop_kill[table_index]),
        .slot_target_i      (slot_target_q),
        .slot_done_o        (slot_done[table_index]),
        .slot_done_kill_o   (slot_done_kill[table_index]),
        .busy_o             (table_busy[table_index]),
        .aged_o             (table_aged[table_index])
    );
  end

  // Late kill last, because the back-end redirect arrives late
  logic [1:0] drop_kill;

  always_comb begin
    for (int unsigned kill = 0; kill < 2; kill++) begin
      drop_kill[kill] = slot_drop;
      for (int unsigned table_index = 0; table_index < IndTables; table_index++) begin
        drop_kill[kill] = drop_kill[kill] || table_drop_kill[table_index][kill];
      end
    end
  end

  assign drop_o = req_kill_i ? drop_kill[1] : drop_kill[0];
  assign aged_o = |table_aged;

  // S1 provider: the longest table that hits
  logic resp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= req_go && !req_kill_i;
    end
  end

  always_comb begin
    resp_hit_o = 1'b0;
    resp_target_o = '0;
    resp_meta_o = '0;
    for (int unsigned table_index = 0; table_index < IndTables; table_index++) begin
      if (table_hit[table_index]) begin
        resp_hit_o = 1'b1;
        resp_target_o = {table_target[table_index], 1'b0};
        resp_meta_o.provider = 2'(table_index + 1);
        resp_meta_o.ctr = table_ctr[table_index];
      end
    end
    resp_meta_o.free = table_free;
  end

  assign resp_valid_o = resp_valid_q;

  logic unused_update;
  assign unused_update = ^{update_i.target[0], update_i.br_taken, update_i.pred_slots};


  // Assertions
  a_tables_with_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_read != '0 |-> resp_valid_o)
  else $error("indirect table answered without a response");

  a_hit_implies_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (table_hit & ~table_read) == '0 && (table_free & ~table_read) == '0)
  else $error("indirect hit or free bit from a table that was not read");

  a_one_allocation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      write_valid & ~write_target
  ) <= 1 && $countones(
      write_valid
  ) <= 2)
  else $error("indirect update writes too many tables");

  a_no_write_without_indirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !update_indirect |-> write_valid == '0)
  else $error("indirect write for a block that did not end in an indirect jump");

  logic [Slots-1:0][IndTables-1:0] slot_done_by_slot;
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned table_index = 0; table_index < IndTables; table_index++) begin
        slot_done_by_slot[slot][table_index] = slot_done[table_index][slot];
      end
    end
  end

  a_drop_follows_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_o == (|table_drop || slot_drop))
  else $error("indirect drop differs from the drop of the kill taken");

  a_slot_done_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_done_by_slot & ~slot_owner_q) == '0)
  else $error("indirect target slot written by a table that does not own it");

  a_slot_taken_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_needed && slot_found |-> slot_owner_q[slot_free] == '0)
  else $error("indirect target slot %0d reused while owned", slot_free);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        req_valid_i,
        req_kill_i,
        enable_i,
        update_i.valid,
        resp_valid_o,
        resp_hit_o,
        drop_o,
        busy_o,
        slot_owner_q
      }
  ))
  else $error("unknown control on indirect predictor ports");

  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_go |-> !$isunknown(
      {req_pc_i, req_hist_i}
  ))
  else $error("unknown indirect request");

  a_update_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_indirect |-> !$isunknown(
      {update_i.pc, update_i.target, update_i.mispredict, update_i.meta.ind, update_i.meta.hist}
  ))
  else $error("unknown field in an indirect update");

endmodule
