// Micro-BTB: a small fully associative copy of main-BTB entries in flops, searched with the S0 PC.
// A hit gives the block's end, outcome and next PC in the same cycle, so a loop that fits in the
// table is predicted one block per cycle. Entries are written from S2 whenever the final prediction
// disagrees with the one made here, and the two-bit branch counters follow the commit updates.
module sq_ubtb
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    parameter int unsigned LoBits = TargetLoBits,
    localparam int unsigned IndexBits = $clog2(Cfg.UbtbEntries),
    localparam int unsigned HwIdxBits = $clog2(Cfg.FetchBytes / 2)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // S0 lookup
    input  logic      [  VaddrBits-1:1] lookup_pc_i,
    input  logic      [UbtbTagBits-1:0] lookup_tag_i,
    output logic                        hit_o,
    output logic      [  IndexBits-1:0] hit_index_o,
    output sq_pred_t                    pred_o,
    output logic      [     LoBits-1:0] target_lo_o,
    output sq_carry_e                   target_carry_o,
    output sq_vaddr_t                   next_pc_o,
    output logic      [  VaddrBits-1:1] fall_pc_o,

    // S2 training
    input logic                                       train_valid_i,
    input logic                                       train_keep_i,
    input logic      [UbtbTagBits-1:0]                train_tag_i,
    input logic                                       train_cut_i,
    input sq_cfi_e   [            1:0]                train_kind_i,
    input logic      [            1:0][HwIdxBits-1:0] train_offset_i,
    input logic      [            1:0][   LoBits-1:0] train_lo_i,
    input sq_carry_e [            1:0]                train_carry_i,
    input logic      [            1:0]                train_dir_i,

    // Commit update
    input logic                          update_valid_i,
    input logic        [UbtbTagBits-1:0] update_tag_i,
    input sq_br_slot_t [            1:0] update_cfi_i,
    input logic        [            1:0] update_taken_i
);

  localparam int unsigned Entries = Cfg.UbtbEntries;
  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;
  localparam int unsigned PacketBits = $clog2(Cfg.FetchBytes);
  localparam int unsigned UpperBits = VaddrBits - LoBits - 1;
  localparam int unsigned PacketNumBits = VaddrBits - PacketBits;
  localparam sq_hw_t LastHw = sq_hw_t'(Halfwords - 1);

  typedef struct packed {
    sq_cfi_e kind;
    logic [HwIdxBits-1:0] offset;
    logic [LoBits-1:0] lo;
    sq_carry_e carry;
    logic [1:0] counter;
  } slot_t;

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0][UbtbTagBits-1:0] tag_q;
  logic [Entries-1:0] cut_q;
  slot_t [Entries-1:0][1:0] slot_q;
  logic [IndexBits-1:0] round_robin_q;

  // Search and per-entry prediction
  logic [Entries-1:0] lookup_match;
  sq_pred_t [Entries-1:0] entry_pred;
  logic [Entries-1:0][LoBits-1:0] entry_lo;
  logic [Entries-1:0][1:0] entry_carry;
  sq_hw_t start;

  assign start = sq_hw_t'(lookup_pc_i[PacketBits-1:1]);

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    sq_br_slot_t [1:0] slots;
    logic [1:0] dir;
    logic taken_slot;

    for (genvar s = 0; s < 2; s++) begin : g_slot
      assign slots[s] = '{
              valid: slot_q[e][s].kind != SqCfiNone,
              offset: sq_hw_t'(slot_q[e][s].offset),
              kind: slot_q[e][s].kind
          };
      assign dir[s] = slot_q[e][s].counter[1];
    end

    assign lookup_match[e] = enable_i && valid_q[e] && (tag_q[e] == lookup_tag_i);

    sq_bpu_slot_sel #(
        .Cfg(Cfg)
    ) u_slot_sel (
        .start_i     (start),
        .cut_i       (cut_q[e]),
        .slots_i     (slots),
        .dir_i       (dir),
        .pred_o      (entry_pred[e]),
        .taken_slot_o(taken_slot)
    );

    assign entry_lo[e] = slot_q[e][taken_slot].lo;
    assign entry_carry[e] = slot_q[e][taken_slot].carry;
  end

  // One-hot select of the hitting entry
  sq_pred_t hit_pred;
  logic [LoBits-1:0] hit_lo;
  logic [1:0] hit_carry;

  always_comb begin
    hit_pred = '0;
    hit_lo = '0;
    hit_carry = '0;
    hit_index_o = '0;
    for (int e = 0; e < Entries; e++) begin
      if (lookup_match[e]) begin
        hit_pred = hit_pred | entry_pred[e];
        hit_lo = hit_lo | entry_lo[e];
        hit_carry = hit_carry | entry_carry[e];
        hit_index_o = hit_index_o | IndexBits'(e);
      end
    end
  end

  assign hit_o = |lookup_match;

  always_comb begin
    pred_o = '0;
    pred_o.end_offset = LastHw;
    if (hit_o) pred_o = hit_pred;
  end

  assign target_lo_o = hit_lo;
  assign target_carry_o = sq_carry_e'(hit_carry);

  // Next PC, with both carry adders and the packet increment off the search path
  logic [UpperBits-1:0] upper;
  logic [UpperBits-1:0] upper_inc;
  logic [UpperBits-1:0] upper_dec;
  logic [UpperBits-1:0] target_upper;
  logic [PacketNumBits-1:0] packet;
  logic [PacketNumBits-1:0] packet_inc;
  sq_vaddr_t fall_pc;

  assign upper = lookup_pc_i[VaddrBits-1:LoBits+1];
  assign upper_inc = upper + 1'b1;
  assign upper_dec = upper - 1'b1;
  assign packet = lookup_pc_i[VaddrBits-1:PacketBits];
  assign packet_inc = packet + 1'b1;

  always_comb begin
    unique case (hit_carry)
      SqCarryInc: target_upper = upper_inc;
      SqCarryDec: target_upper = upper_dec;
      default: target_upper = upper;
    endcase
  end

  assign fall_pc = (pred_o.end_offset == LastHw) ? {packet_inc, PacketBits'(0)} :
      {packet, HwIdxBits'(pred_o.end_offset + 1'b1), 1'b0};
  assign next_pc_o = pred_o.taken ? {target_upper, hit_lo, 1'b0} : fall_pc;
  assign fall_pc_o = fall_pc[VaddrBits-1:1];

  // Training: the entry that holds the tag, else a free entry, else round robin
  logic [Entries-1:0] train_match;
  logic train_hit;
  logic [IndexBits-1:0] train_index;
  logic any_free;
  logic [IndexBits-1:0] free_index;
  logic [IndexBits-1:0] write_index;
  logic train_write;
  logic train_drop;

  always_comb begin
    train_index = '0;
    any_free = 1'b0;
    free_index = '0;
    for (int e = 0; e < Entries; e++) begin
      train_match[e] = valid_q[e] && (tag_q[e] == train_tag_i);
      if (train_match[e]) train_index = train_index | IndexBits'(e);
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        any_free   = 1'b1;
        free_index = IndexBits'(e);
      end
    end
  end

  assign train_hit   = |train_match;
  assign write_index = train_hit ? train_index : (any_free ? free_index : round_robin_q);
  assign train_write = train_valid_i && train_keep_i;
  assign train_drop  = train_valid_i && !train_keep_i && train_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      round_robin_q <= '0;
    end else begin
      if (train_write) valid_q[write_index] <= 1'b1;
      if (train_drop) valid_q[train_index] <= 1'b0;
      if (train_write && !train_hit && !any_free) begin
        round_robin_q <= (round_robin_q == IndexBits'(Entries - 1)) ? '0 : round_robin_q + 1'b1;
      end
    end
  end

  // Counter training from commit
  logic [Entries-1:0] update_match;
  logic [Entries-1:0][1:0] bump;
  logic [Entries-1:0][1:0] bump_up;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      update_match[e] = update_valid_i && valid_q[e] && (tag_q[e] == update_tag_i);
      for (int s = 0; s < 2; s++) begin
        bump[e][s] = 1'b0;
        bump_up[e][s] = 1'b0;
        for (int c = 0; c < 2; c++) begin
          if (update_cfi_i[c].valid && (update_cfi_i[c].kind == SqCfiBranch) &&
              (slot_q[e][s].kind == SqCfiBranch) &&
              (sq_hw_t'(slot_q[e][s].offset) == update_cfi_i[c].offset)) begin
            bump[e][s] = update_match[e];
            bump_up[e][s] = update_taken_i[c];
          end
        end
      end
    end
  end

  // Entry payload; a training write wins over a counter update of the same entry
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Entries; e++) begin
      if (train_write && (write_index == IndexBits'(e))) begin
        tag_q[e] <= train_tag_i;
        cut_q[e] <= train_cut_i;
        for (int s = 0; s < 2; s++) begin
          slot_q[e][s] <= '{
              kind: train_kind_i[s],
              offset: train_offset_i[s],
              lo: train_lo_i[s],
              carry: train_carry_i[s],
              counter: train_dir_i[s] ? 2'b10 : 2'b01
          };
        end
      end else begin
        for (int s = 0; s < 2; s++) begin
          if (bump[e][s] && bump_up[e][s] && (slot_q[e][s].counter != 2'b11)) begin
            slot_q[e][s].counter <= slot_q[e][s].counter + 1'b1;
          end else if (bump[e][s] && !bump_up[e][s] && (slot_q[e][s].counter != 2'b00)) begin
            slot_q[e][s].counter <= slot_q[e][s].counter - 1'b1;
          end
        end
      end
    end
  end

  // Assertions
  a_lookup_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_match))
  else $error("sq_ubtb: several entries hit one lookup");

  a_train_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_valid_i |-> $onehot0(train_match))
  else $error("sq_ubtb: several entries hold the training tag");

  a_update_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(update_match))
  else $error("sq_ubtb: several entries hold the update tag");

  a_hit_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(hit_o))
  else $error("sq_ubtb: unknown hit");

  a_train_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {train_valid_i, update_valid_i}
  ))
  else $error("sq_ubtb: unknown training or update valid");

  a_keep_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_valid_i |-> !$isunknown(
      train_keep_i
  ))
  else $error("sq_ubtb: unknown training kind");

  a_write_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      train_write |-> (int'(write_index) < Entries))
  else $error("sq_ubtb: write index out of range");

endmodule
