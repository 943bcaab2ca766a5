// Main BTB: BtbSets sets of BtbWays block entries, split into PredBanks banks by the low set bits.
// Each way of a bank is its own single-port SRAM, so a prediction reads the four ways of one set in
// S0 and compares partial tags in S1. Commit updates that would change the entry wait in one queue
// that serves every bank in parallel. Each update reads its set first and writes the way that
// already holds its tag, so that blocks which commit several times before their first write lands
// never take a second way. A reset sweep zeroes every set.
module sq_btb
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Prediction read (S0), made when requested and not killed, and response (S1)
    input  logic                req_valid_i,
    input  logic                req_kill_i,
    input  sq_vaddr_t           req_pc_i,
    output logic                resp_valid_o,
    output logic                resp_hit_o,
    output logic          [1:0] resp_way_o,
    output sq_btb_entry_t       resp_entry_o,

    // Commit update
    input  sq_pred_update_t update_i,
    output logic            drop_o,
    output logic            busy_o,
    output logic            aged_o
);

  localparam int unsigned Ways = Cfg.BtbWays;
  localparam int unsigned Banks = Cfg.PredBanks;
  localparam int unsigned PacketBits = $clog2(Cfg.FetchBytes);
  localparam int unsigned SetBits = $clog2(Cfg.BtbSets);
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned RowBits = SetBits - BankBits;
  localparam int unsigned Rows = Cfg.BtbSets / Banks;
  localparam int unsigned WayBits = 2;
  localparam int unsigned TagLsb = PacketBits + SetBits;
  localparam int unsigned LfsrBits = 8;

  typedef struct packed {
    logic [WayBits-1:0] way;
    sq_btb_entry_t entry;
  } btb_write_t;

  typedef sq_btb_entry_t [Ways-1:0] btb_set_t;

  // Partial tag: packet address bits above the set index, xor-folded, and the start halfword.
  // Blocks that start at different halfwords of one packet keep entries of their own, so a
  // block entered mid-packet never overwrites the branches of the block before it.
  function automatic logic [BtbTagBits-1:0] fold_tag(input sq_vaddr_t pc);
    logic [BtbTagBits-1:0] tag;
    tag = '0;
    for (int unsigned pos = TagLsb; pos < VaddrBits; pos++) begin
      tag[(pos-TagLsb)%BtbTagBits] = tag[(pos-TagLsb)%BtbTagBits] ^ pc[pos];
    end
    for (int unsigned pos = 1; pos < $clog2(Cfg.FetchBytes); pos++) begin
      tag[BtbTagBits-pos] = tag[BtbTagBits-pos] ^ pc[pos];
    end
    return tag;
  endfunction

  // Reset sweep, walked by the update queue
  logic sweep;

  assign busy_o = sweep;

  // Update filter and entry build
  logic update_send;
  logic slots_differ;
  btb_write_t update_write;
  logic [LfsrBits-1:0] lfsr_q;

  // Slots are compared up to the block end only. The prediction lists no slot behind its taken
  // end while the summary runs to the packet end, so a full compare would rewrite the entry at
  // every commit of such a block.
  always_comb begin
    slots_differ = 1'b0;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      logic pred_in_block;
      logic pd_in_block;
      pred_in_block = update_i.pred_slots[slot].valid &&
          update_i.pred_slots[slot].offset <= update_i.end_offset;
      pd_in_block = update_i.pd.cfi[slot].valid &&
          update_i.pd.cfi[slot].offset <= update_i.end_offset;
      if (pred_in_block != pd_in_block) slots_differ = 1'b1;
      if (pd_in_block &&
          (update_i.pred_slots[slot].offset != update_i.pd.cfi[slot].offset ||
           update_i.pred_slots[slot].kind != update_i.pd.cfi[slot].kind)) begin
        slots_differ = 1'b1;
      end
    end
    update_send = update_i.valid && (update_i.pd.cfi[0].valid || update_i.pd.cfi[1].valid) &&
        (!update_i.meta.btb.hit || update_i.mispredict || slots_differ);

    update_write.way = update_i.meta.btb.hit ? update_i.meta.btb.way : lfsr_q[WayBits-1:0];
    update_write.entry.tag = fold_tag(update_i.pc);
    update_write.entry.cut = update_i.pd.third;
    for (int unsigned slot = 0; slot < 2; slot++) begin
      update_write.entry.slots[slot] = '0;
      if (update_i.pd.cfi[slot].valid) begin
        update_write.entry.slots[slot].valid = 1'b1;
        update_write.entry.slots[slot].offset = update_i.pd.cfi[slot].offset;
        update_write.entry.slots[slot].kind = update_i.pd.cfi[slot].kind;
        update_write.entry.slots[slot].target.lo = update_i.pd.cfi[slot].target_lo;
        update_write.entry.slots[slot].target.carry = update_i.pd.cfi[slot].carry;
        // Indirect targets are known only for the slot that ended the block
        if (update_i.pd.cfi[slot].kind inside {SqCfiRet, SqCfiInd, SqCfiIndCall, SqCfiRetCall} &&
            update_i.taken && update_i.end_offset == update_i.pd.cfi[slot].offset) begin
          update_write.entry.slots[slot].target = sq_target_compress(update_i.pc, update_i.target);
        end
      end
    end
  end

  // Victim way for a block that missed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= LfsrBits'(1);
    end else if (update_send && !update_i.meta.btb.hit) begin
      lfsr_q <= {lfsr_q[LfsrBits-2:0], lfsr_q[7] ^ lfsr_q[5] ^ lfsr_q[4] ^ lfsr_q[3]};
    end
  end

  // Update queue and banks, one SRAM per way
  logic pred_read;
  logic pred_live;
  logic [BankBits-1:0] pred_bank;
  logic [RowBits-1:0] pred_row;
  logic queue_drop;
  logic [1:0] queue_drop_kill;
  logic [Banks-1:0] bank_pred_read;
  btb_set_t [Banks-1:0] bank_rdata;
  logic [Banks-1:0] issue_valid;
  logic [1:0][Banks-1:0] issue_valid_kill;
  logic [Banks-1:0] issue_write;
  logic [Banks-1:0][RowBits-1:0] issue_row;
  btb_write_t [Banks-1:0] issue_data;
  btb_set_t [Banks-1:0] write_set;
  logic [Banks-1:0][Ways-1:0] write_ways;
  logic [Banks-1:0] rmw_valid;
  btb_write_t [Banks-1:0] rmw_data;
  btb_write_t [Banks-1:0] rmw_wdata;
  logic [$clog2(Cfg.UpdQueueDepth+1)-1:0] queue_count;

  assign pred_bank = req_pc_i[PacketBits+:BankBits];
  assign pred_row  = req_pc_i[PacketBits+BankBits+:RowBits];
  assign pred_read = req_valid_i && enable_i && !sweep;
  assign pred_live = pred_read && !req_kill_i;

  // A write goes to its own way only
  for (genvar bank = 0; bank < Banks; bank++) begin : g_write
    assign write_set[bank] = {Ways{issue_data[bank].entry}};
    for (genvar way = 0; way < Ways; way++) begin : g_way
      assign write_ways[bank][way] = issue_data[bank].way == WayBits'(way);
    end
  end

  sq_pred_array #(
      .Cfg(Cfg),
      .row_t(btb_set_t),
      .entry_t(btb_write_t),
      .Rows(Rows),
      .Rmw(1'b1),
      .Lanes(Ways)
  ) u_array (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pred_valid_i (pred_read),
      .pred_kill_i  (req_kill_i),
      .pred_bank_i  (pred_bank),
      .pred_row_i   (pred_row),
      .pred_read_o  (bank_pred_read),
      .rdata_o      (bank_rdata),
      .push_valid_i (update_send),
      .push_bank_i  (update_i.pc[PacketBits+:BankBits]),
      .push_row_i   (update_i.pc[PacketBits+BankBits+:RowBits]),
      .push_entry_i (update_write),
      .push_drop_o  (queue_drop),
      .push_drop_kill_o(queue_drop_kill),
      .issue_valid_o(issue_valid),
      .issue_valid_kill_o(issue_valid_kill),
      .issue_write_o(issue_write),
      .issue_row_o  (issue_row),
      .issue_entry_o(issue_data),
      .write_row_i  (write_set),
      .write_lanes_i(write_ways),
      .rmw_valid_o  (rmw_valid),
      .rmw_entry_o  (rmw_data),
      .rmw_entry_i  (rmw_wdata),
      .count_o      (queue_count),
      .aged_o       (aged_o),
      .sweep_o      (sweep)
  );

  assign drop_o = queue_drop;

  // Way of an update, from its set read. A way that holds the same tag with a valid slot takes
  // the write, else the lowest empty way, else the hit way or victim chosen at commit. No other
  // write of the row can land between the read and the write, because the queue keeps updates of
  // one row in order.
  for (genvar bank = 0; bank < Banks; bank++) begin : g_rmw
    btb_write_t queued;
    btb_write_t merged;
    logic [BtbTagBits-1:0] queued_tag;

    assign queued = rmw_data[bank];
    assign queued_tag = queued.entry.tag;

    always_comb begin
      merged = queued;
      for (int way = Ways - 1; way >= 0; way--) begin
        if (!bank_rdata[bank][way].slots[0].valid && !bank_rdata[bank][way].slots[1].valid) begin
          merged.way = WayBits'(way);
        end
      end
      for (int way = Ways - 1; way >= 0; way--) begin
        if (bank_rdata[bank][way].tag == queued_tag &&
            (bank_rdata[bank][way].slots[0].valid || bank_rdata[bank][way].slots[1].valid)) begin
          merged.way = WayBits'(way);
        end
      end
    end

    assign rmw_wdata[bank] = merged;
  end

  // S1 registers
  logic resp_valid_q;
  logic [BankBits-1:0] resp_bank_q;
  logic [BtbTagBits-1:0] resp_tag_q;
  sq_hw_t resp_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= pred_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pred_live) begin
      resp_bank_q  <= pred_bank;
      resp_tag_q   <= fold_tag(req_pc_i);
      resp_start_q <= sq_hw_t'(req_pc_i[PacketBits-1:1]);
    end
  end

  // S1 tag compare
  sq_btb_entry_t [Ways-1:0] set_entries;
  logic [Ways-1:0] way_hit;
  logic [WayBits-1:0] hit_way;
  sq_btb_entry_t hit_entry;
  logic [1:0] slot_used;

  always_comb begin
    set_entries = bank_rdata[resp_bank_q];
    for (int unsigned way = 0; way < Ways; way++) begin
      way_hit[way] = set_entries[way].tag == resp_tag_q &&
          (set_entries[way].slots[0].valid || set_entries[way].slots[1].valid);
    end
    hit_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (way_hit[way]) hit_way = WayBits'(way);
    end
    hit_entry = set_entries[hit_way];
  end

  // Slots before the start halfword belong to another block of the packet; the rest move to the
  // front so that slot order matches the pre-decode order of this block.
  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      slot_used[slot] = hit_entry.slots[slot].valid && hit_entry.slots[slot].offset >= resp_start_q;
    end
    resp_entry_o = '0;
    if (resp_hit_o) begin
      resp_entry_o.tag = hit_entry.tag;
      if (slot_used[0]) begin
        resp_entry_o.slots[0] = hit_entry.slots[0];
        resp_entry_o.slots[1] = slot_used[1] ? hit_entry.slots[1] : '0;
        resp_entry_o.cut = hit_entry.cut && slot_used[1];
      end else if (slot_used[1]) begin
        resp_entry_o.slots[0] = hit_entry.slots[1];
      end
    end
  end

  assign resp_valid_o = resp_valid_q;
  assign resp_hit_o   = resp_valid_q && (way_hit != '0);
  assign resp_way_o   = resp_hit_o ? hit_way : '0;

  logic unused_queue;
  assign unused_queue = ^{
      bank_pred_read, issue_valid, issue_valid_kill, issue_write, issue_row, queue_count,
      queue_drop_kill
  };

  // Assertions
  a_read_data_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_q |-> !rmw_valid[resp_bank_q])
  else $error("BTB bank read data claimed by the lookup and the update queue");

  a_one_way_per_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_q |-> $onehot0(way_hit))
  else $error("BTB lookup matched %b, one block in several ways", way_hit);

  a_busy_no_resp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep |-> !pred_read)
  else $error("BTB prediction read during the sweep");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid_i, req_kill_i, enable_i, update_i.valid, resp_valid_o, resp_hit_o, drop_o, busy_o}
  ))
  else $error("unknown valid on BTB ports");

  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> !$isunknown(req_pc_i))
  else $error("unknown BTB request PC");

  a_update_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_i.valid |-> !$isunknown(
      {
        update_i.pc,
        update_i.taken,
        update_i.end_offset,
        update_i.target,
        update_i.br_taken,
        update_i.mispredict
      }
  ))
  else $error("unknown field in a BTB update");

endmodule
