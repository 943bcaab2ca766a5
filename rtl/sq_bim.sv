// Bimodal base predictor: BimRows rows of one split counter per halfword position, with the
// direction (P) and hysteresis (H) bits in separate single-port SRAMs, both banked by the low row
// bits. A prediction reads P and H of one row in S0. A commit update that would change a counter
// waits in a queue shared by the banks, reads both rows when its bank is free, and writes H (and P
// when a bit of P flips) in a later free cycle, with every bank serving an update of its own in the
// same cycle. A reset sweep clears every counter to strongly not-taken. Updates that the captured
// counters say will change something are counted per bucket of row and position, once when queued
// and once when written, so that the filter can tell whether a block's captured P and H may have
// gone stale while it was in flight.
module sq_bim
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Prediction read (S0), made when requested and not killed, and response (S1)
    input  logic                             req_valid_i,
    input  logic                             req_kill_i,
    input  sq_vaddr_t                        req_pc_i,
    output logic                             resp_valid_o,
    output logic      [Cfg.FetchBytes/2-1:0] resp_p_o,
    output logic      [Cfg.FetchBytes/2-1:0] resp_h_o,

    // Write counts of the slots' buckets (S1), taken with the final slot offsets
    input  sq_hw_t [1:0]                        resp_offset_i,
    output logic   [1:0][BimWriteCountBits-1:0] resp_writes_o,

    // Commit update
    input  sq_pred_update_t update_i,
    output logic            drop_o,
    output logic            busy_o,
    output logic            aged_o
);

  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;
  localparam int unsigned Banks = Cfg.PredBanks;
  localparam int unsigned PacketBits = $clog2(Cfg.FetchBytes);
  localparam int unsigned IndexBits = $clog2(Cfg.BimRows);
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned RowBits = IndexBits - BankBits;
  localparam int unsigned Rows = Cfg.BimRows / Banks;
  localparam int unsigned HwIdxBits = $clog2(Halfwords);
  localparam int unsigned HashBits = HwIdxBits;
  localparam int unsigned BucketBits = BankBits + HashBits;
  localparam int unsigned Buckets = 1 << BucketBits;

  typedef logic [Halfwords-1:0] counter_row_t;

  // Row of one bank, P and H in SRAMs of their own
  typedef struct packed {
    counter_row_t p;
    counter_row_t h;
  } bim_row_t;

  // One branch of an update: position and outcome
  typedef struct packed {
    logic   valid;
    sq_hw_t offset;
    logic   taken;
  } bim_branch_t;

  typedef bim_branch_t [1:0] bim_branch_pair_t;

  // Branches of a counted update, kept through the row read for the written count
  typedef struct packed {
    logic   valid;
    sq_hw_t offset;
  } bim_counted_t;

  typedef bim_counted_t [1:0] bim_counted_pair_t;

  typedef struct packed {
    bim_counted_pair_t counted;
    bim_branch_pair_t  branches;
  } bim_update_t;

  typedef struct packed {
    bim_counted_pair_t counted;
    logic p_write;
    counter_row_t p;
    counter_row_t h;
  } bim_row_write_t;

  localparam int unsigned UpdateBits = $bits(bim_update_t);
  localparam int unsigned RowWriteBits = $bits(bim_row_write_t);
  localparam int unsigned DataBits = (RowWriteBits > UpdateBits) ? RowWriteBits : UpdateBits;

  typedef logic [BimWriteCountBits-1:0] write_count_t;

  // Bucket of a branch: bank, and low row bits with the position reversed into them, so that the
  // branches of a short loop land in buckets of their own
  function automatic logic [BucketBits-1:0] bucket_of(
      input logic [BankBits-1:0] bank, input logic [HashBits-1:0] row, input sq_hw_t offset);
    logic [HashBits-1:0] hash;
    hash = row;
    for (int unsigned bit_idx = 0; bit_idx < HwIdxBits; bit_idx++) begin
      hash[HashBits-1-bit_idx] = hash[HashBits-1-bit_idx] ^ offset[bit_idx];
    end
    return {hash, bank};
  endfunction

  // Reset sweep, walked by the update queue
  logic sweep;

  assign busy_o = sweep;

  // Write counts per bucket, of counted updates queued and written
  write_count_t [Buckets-1:0] queued_q;
  write_count_t [Buckets-1:0] written_q;
  logic [BankBits-1:0] update_bank;
  logic [RowBits-1:0] update_row;
  logic [1:0][BucketBits-1:0] update_bucket;

  assign update_bank = update_i.pc[PacketBits+:BankBits];
  assign update_row  = update_i.pc[PacketBits+BankBits+:RowBits];

  // No-change filter: skip a branch whose counter was strong in its outcome at prediction time,
  // unless a counted update of its bucket was queued after the prediction read or was still
  // unwritten at it. Such a branch is sent but not counted, so that the resends of a loop that
  // runs ahead of its commits do not keep each other going. Branches behind the block end are
  // skipped too. The summary runs to the packet end, and such a branch would be trained not-taken
  // against the block of the same packet that really runs it.
  bim_update_t update_entry;
  logic update_send;

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      logic executed;
      logic branch;
      logic captured;
      logic settled;
      logic stale;
      update_bucket[slot] =
          bucket_of(update_bank, update_row[HashBits-1:0], update_i.pd.cfi[slot].offset);
      executed = update_i.pd.cfi[slot].offset <= update_i.end_offset;
      branch = update_i.pd.cfi[slot].valid && update_i.pd.cfi[slot].kind == SqCfiBranch && executed;
      captured = update_i.pred_slots[slot].valid && update_i.meta.bim.valid[slot] &&
          update_i.pred_slots[slot].offset == update_i.pd.cfi[slot].offset;
      settled = update_i.meta.bim.p[slot] == update_i.br_taken[slot] &&
          update_i.meta.bim.h[slot] == update_i.br_taken[slot];
      stale = queued_q[update_bucket[slot]] != update_i.meta.bim.writes[slot];
      update_entry.branches[slot].valid = branch && !(captured && settled && !stale);
      update_entry.branches[slot].offset = update_i.pd.cfi[slot].offset;
      update_entry.branches[slot].taken = update_i.br_taken[slot];
      update_entry.counted[slot].valid = branch && !(captured && settled);
      update_entry.counted[slot].offset = update_i.pd.cfi[slot].offset;
    end
    update_send = update_i.valid &&
        (update_entry.branches[0].valid || update_entry.branches[1].valid);
  end

  // Update queue
  logic pred_read;
  logic pred_live;
  logic [BankBits-1:0] pred_bank;
  logic [RowBits-1:0] pred_row;
  logic queue_drop;
  logic [1:0] queue_drop_kill;
  logic [Banks-1:0] issue_valid;
  logic [1:0][Banks-1:0] issue_valid_kill;
  logic [Banks-1:0] issue_write;
  logic [Banks-1:0][RowBits-1:0] issue_row;
  logic [Banks-1:0][DataBits-1:0] issue_data;
  logic [Banks-1:0] rmw_valid;
  logic [Banks-1:0][DataBits-1:0] rmw_data;
  logic [Banks-1:0][DataBits-1:0] rmw_wdata;
  logic [$clog2(Cfg.UpdQueueDepth+1)-1:0] queue_count;

  assign pred_bank = req_pc_i[PacketBits+:BankBits];
  assign pred_row  = req_pc_i[PacketBits+BankBits+:RowBits];
  assign pred_read = req_valid_i && enable_i && !sweep;
  assign pred_live = pred_read && !req_kill_i;

  // Holding registers in front of the queue. An update that finds the queue full waits here, and
  // the oldest held update enters the queue ahead of any new one, so a short run of full cycles
  // costs no update. Only an update that meets a full queue with every register taken is dropped,
  // and every update is dropped during the sweep.
  typedef struct packed {
    logic [BankBits-1:0] bank;
    logic [RowBits-1:0] row;
    bim_update_t entry;
  } bim_held_t;

  localparam int unsigned HoldDepth = 2;
  localparam int unsigned HoldCountBits = $clog2(HoldDepth + 1);
  localparam int unsigned HoldIdxBits = $clog2(HoldDepth);

  bim_held_t [HoldDepth-1:0] hold_q;
  bim_held_t [HoldDepth-1:0] hold_d;
  logic [HoldCountBits-1:0] hold_count_q;
  logic [HoldCountBits-1:0] hold_left;
  bim_held_t incoming;
  bim_held_t push_held;
  logic held_any;
  logic head_taken;
  logic incoming_waits;
  logic hold_write;
  logic push_valid;
  logic update_drop;

  assign incoming.bank = update_bank;
  assign incoming.row = update_row;
  assign incoming.entry = update_entry;
  assign held_any = hold_count_q != '0;
  assign push_valid = held_any || update_send;
  assign push_held = held_any ? hold_q[0] : incoming;
  assign head_taken = held_any && !queue_drop;
  assign hold_left = hold_count_q - HoldCountBits'(head_taken);
  assign incoming_waits = update_send && (held_any || queue_drop);
  assign update_drop = update_send &&
      (sweep || (incoming_waits && hold_left == HoldCountBits'(HoldDepth)));
  assign hold_write = incoming_waits && !update_drop;

  always_comb begin
    hold_d = hold_q;
    if (head_taken) begin
      for (int unsigned i = 0; i + 1 < HoldDepth; i++) hold_d[i] = hold_q[i+1];
    end
    if (hold_write) hold_d[hold_left[HoldIdxBits-1:0]] = incoming;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_count_q <= '0;
    end else begin
      hold_count_q <= hold_left + HoldCountBits'(hold_write);
    end
  end

  always_ff @(posedge clk_i) begin
    hold_q <= hold_d;
  end

  // Drop for either value of the kill. The kill picks last, because the back-end redirect
  // arrives late.
  logic [1:0] update_drop_kill;

  always_comb begin
    for (int unsigned kill = 0; kill < 2; kill++) begin
      update_drop_kill[kill] = update_send && (sweep ||
          ((held_any || queue_drop_kill[kill]) &&
           hold_count_q - HoldCountBits'(held_any && !queue_drop_kill[kill]) ==
           HoldCountBits'(HoldDepth)));
    end
  end

  assign drop_o = req_kill_i ? update_drop_kill[1] : update_drop_kill[0];

  // Banks of P and H. A write of H alone leaves P idle.
  bim_row_t [Banks-1:0] rdata;
  bim_row_t [Banks-1:0] write_row;
  logic [Banks-1:0][1:0] write_lanes;
  counter_row_t [Banks-1:0] p_rdata;
  counter_row_t [Banks-1:0] h_rdata;
  logic [Banks-1:0] bank_pred_read;
  logic [Banks-1:0] bank_update;
  bim_counted_pair_t [Banks-1:0] bank_written;

  assign bank_update = issue_valid;

  sq_pred_array #(
      .Cfg    (Cfg),
      .row_t  (bim_row_t),
      .entry_t(logic [DataBits-1:0]),
      .Rows   (Rows),
      .Rmw    (1'b1),
      .Lanes  (2)
  ) u_array (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pred_valid_i (pred_read),
      .pred_kill_i  (req_kill_i),
      .pred_bank_i  (pred_bank),
      .pred_row_i   (pred_row),
      .pred_read_o  (bank_pred_read),
      .rdata_o      (rdata),
      .push_valid_i (push_valid),
      .push_bank_i  (push_held.bank),
      .push_row_i   (push_held.row),
      .push_entry_i (DataBits'(push_held.entry)),
      .push_drop_o  (queue_drop),
      .push_drop_kill_o(queue_drop_kill),
      .issue_valid_o(issue_valid),
      .issue_valid_kill_o(issue_valid_kill),
      .issue_write_o(issue_write),
      .issue_row_o  (issue_row),
      .issue_entry_o(issue_data),
      .write_row_i  (write_row),
      .write_lanes_i(write_lanes),
      .rmw_valid_o  (rmw_valid),
      .rmw_entry_o  (rmw_data),
      .rmw_entry_i  (rmw_wdata),
      .count_o      (queue_count),
      .aged_o       (aged_o),
      .sweep_o      (sweep)
  );

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    bim_row_write_t row_write;

    assign row_write = bim_row_write_t'(issue_data[bank][RowWriteBits-1:0]);
    assign write_row[bank].p = row_write.p;
    assign write_row[bank].h = row_write.h;
    assign write_lanes[bank] = {row_write.p_write, 1'b1};
    assign bank_written[bank] = (bank_update[bank] && issue_write[bank]) ? row_write.counted : '0;
    assign p_rdata[bank] = rdata[bank].p;
    assign h_rdata[bank] = rdata[bank].h;

    // Counter update on the row read in the previous cycle
    bim_update_t      rmw_update;
    bim_branch_pair_t rmw_branch;
    bim_row_write_t   rmw_row_write;

    always_comb begin
      rmw_update = bim_update_t'(rmw_data[bank][UpdateBits-1:0]);
      rmw_branch = rmw_update.branches;
      rmw_row_write.counted = rmw_update.counted;
      rmw_row_write.p = p_rdata[bank];
      rmw_row_write.h = h_rdata[bank];
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (rmw_branch[slot].valid) begin
          for (int unsigned pos = 0; pos < Halfwords; pos++) begin
            if (rmw_branch[slot].offset == sq_hw_t'(pos)) begin
              // A wrong direction on a weak counter flips P
              if (p_rdata[bank][pos] != rmw_branch[slot].taken &&
                  rmw_row_write.h[pos] != p_rdata[bank][pos]) begin
                rmw_row_write.p[pos] = rmw_branch[slot].taken;
              end
              rmw_row_write.h[pos] = rmw_branch[slot].taken;
            end
          end
        end
      end
      rmw_row_write.p_write = rmw_row_write.p != p_rdata[bank];
      rmw_wdata[bank] = DataBits'(rmw_row_write);
    end
  end

  // Bucket counts. Two branches of one update can share a bucket, so each count can move by two
  // in a cycle.
  logic queue_push;
  logic [Banks-1:0][1:0][BucketBits-1:0] written_bucket;

  assign queue_push = update_send && !update_drop;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        written_bucket[bank][slot] = bucket_of(BankBits'(bank), issue_row[bank][HashBits-1:0],
                                               bank_written[bank][slot].offset);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q  <= '0;
      written_q <= '0;
    end else begin
      for (int unsigned bucket = 0; bucket < Buckets; bucket++) begin
        write_count_t queued_add;
        write_count_t written_add;
        queued_add  = '0;
        written_add = '0;
        for (int unsigned slot = 0; slot < 2; slot++) begin
          if (queue_push && update_entry.counted[slot].valid &&
              update_bucket[slot] == BucketBits'(bucket)) begin
            queued_add = queued_add + 1'b1;
          end
          if (bank_written[bucket%Banks][slot].valid &&
              written_bucket[bucket%Banks][slot] == BucketBits'(bucket)) begin
            written_add = written_add + 1'b1;
          end
        end
        queued_q[bucket]  <= queued_q[bucket] + queued_add;
        written_q[bucket] <= written_q[bucket] + written_add;
      end
    end
  end

  // S1
  logic resp_valid_q;
  logic [BankBits-1:0] resp_bank_q;
  logic [HashBits-1:0] resp_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q <= 1'b0;
    end else begin
      resp_valid_q <= pred_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pred_live) begin
      resp_bank_q <= pred_bank;
      resp_row_q  <= pred_row[HashBits-1:0];
    end
  end

  assign resp_valid_o = resp_valid_q;
  assign resp_p_o = resp_valid_q ? p_rdata[resp_bank_q] : '0;
  assign resp_h_o = resp_valid_q ? h_rdata[resp_bank_q] : '0;

  logic unused_read;
  assign unused_read = ^{bank_pred_read, issue_valid_kill};

  // Writes issued in S0 went to other banks, so the S1 counts are those the row read saw
  for (genvar slot = 0; slot < 2; slot++) begin : g_resp_writes
    assign resp_writes_o[slot] = resp_valid_q ? written_q[bucket_of(
        resp_bank_q, resp_row_q, resp_offset_i[slot]
    )] : '0;
  end

  // Assertions
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_check
    a_rmw_holds_branches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rmw_valid[bank] |-> rmw_data[bank][DataBits-1:UpdateBits] == '0)
    else $error("bimodal row read for an entry that holds no branches");
  end

  logic queue_full;

  assign queue_full = queue_count == $bits(queue_count)'(Cfg.UpdQueueDepth);

  a_drop_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_o |-> sweep || (hold_count_q == HoldCountBits'(HoldDepth) && queue_full))
  else $error("bimodal update dropped with room in the queue or the holding registers");

  a_drop_follows_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_o == update_drop)
  else $error("bimodal drop differs from the drop of the kill taken");

  a_hold_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_any && queue_drop |=> held_any && $stable(
      hold_q[0]
  ))
  else $error("bimodal held update lost at a full queue");

  a_hold_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_count_q <= HoldCountBits'(HoldDepth) && !(sweep && held_any))
  else $error("bimodal holding registers over their depth or in use during the sweep");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        req_valid_i,
        req_kill_i,
        enable_i,
        update_i.valid,
        resp_valid_o,
        drop_o,
        busy_o,
        hold_count_q
      }
  ))
  else $error("unknown valid on bimodal ports");

  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> !$isunknown(req_pc_i))
  else $error("unknown bimodal request PC");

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
  else $error("unknown field in a bimodal update");

endmodule
