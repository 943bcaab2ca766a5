// One tagged table of the indirect predictor, in PredBanks banks by the low index bits.
// Each bank keeps the valid bit, tag and counter in one single-port SRAM and the target in a
// second one, so that an update that only moves the counter can write the first and leave the
// target alone. A prediction reads both in S0 and the tag compare happens in S1. Updates are plain
// writes that wait in the table's own queue, which also walks the reset sweep. A queued write
// names its target by a slot of the predictor's shared target store instead of carrying it.
module sq_ind_table
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    localparam int unsigned IndexBits = $clog2(Cfg.IndirectEntries),
    localparam int unsigned TargetBits = VaddrBits - 1,
    localparam int unsigned Slots = Cfg.UpdQueueDepth,
    localparam int unsigned SlotBits = $clog2(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    // Prediction read (S0), made when requested and not killed
    input logic                  req_valid_i,
    input logic                  req_kill_i,
    input logic [ IndexBits-1:0] req_index_i,
    input logic [IndTagBits-1:0] req_tag_i,

    // Entry read for that prediction (S1)
    output logic                  resp_read_o,
    output logic                  resp_hit_o,
    output logic                  resp_free_o,
    output logic [IndCtrBits-1:0] resp_ctr_o,
    output logic [TargetBits-1:0] resp_target_o,

    // Update write
    input  logic                  push_valid_i,
    input  logic [ IndexBits-1:0] push_index_i,
    input  logic                  push_target_write_i,
    input  logic [IndTagBits-1:0] push_tag_i,
    input  logic [IndCtrBits-1:0] push_ctr_i,
    input  logic [  SlotBits-1:0] push_slot_i,
    output logic                  push_drop_o,
    output logic [           1:0] push_drop_kill_o,

    // Shared target store, and the slots whose target this table wrote in this cycle, also for
    // either value of the kill
    input  logic [Slots-1:0][TargetBits-1:0] slot_target_i,
    output logic [Slots-1:0]                 slot_done_o,
    output logic [      1:0][     Slots-1:0] slot_done_kill_o,

    output logic busy_o,
    output logic aged_o
);

  localparam int unsigned Banks = Cfg.PredBanks;
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned RowBits = IndexBits - BankBits;
  localparam int unsigned Rows = Cfg.IndirectEntries / Banks;

  // Valid, tag and counter of one entry
  typedef struct packed {
    logic valid;
    logic [IndTagBits-1:0] tag;
    logic [IndCtrBits-1:0] ctr;
  } tag_word_t;

  // Queued write; target_write clear leaves the stored target as it is
  typedef struct packed {
    logic target_write;
    logic [IndTagBits-1:0] tag;
    logic [IndCtrBits-1:0] ctr;
    logic [SlotBits-1:0] slot;
  } entry_write_t;

  // Row of one bank, the tag word in one SRAM and the target in another
  typedef struct packed {
    logic [TargetBits-1:0] target;
    tag_word_t word;
  } ind_row_t;

  localparam int unsigned TagWordBits = $bits(tag_word_t);
  localparam int unsigned LaneBits[2] = '{TagWordBits, TargetBits};

  // Update queue and banks
  logic [BankBits-1:0] pred_bank;
  entry_write_t push_write;
  logic [Banks-1:0] bank_pred_read;
  ind_row_t [Banks-1:0] rdata;
  logic [Banks-1:0] issue_valid;
  logic [1:0][Banks-1:0] issue_valid_kill;
  logic [Banks-1:0] issue_write;
  logic [Banks-1:0][RowBits-1:0] issue_row;
  entry_write_t [Banks-1:0] issue_data;
  ind_row_t [Banks-1:0] write_row;
  logic [Banks-1:0][1:0] write_lanes;
  logic [Banks-1:0] rmw_valid;
  entry_write_t [Banks-1:0] rmw_data;
  logic [$clog2(Cfg.UpdQueueDepth+1)-1:0] queue_count;
  logic sweep;
  logic [Banks-1:0][Slots-1:0] bank_slot_done;
  logic [1:0][Banks-1:0][Slots-1:0] bank_slot_done_kill;

  assign pred_bank = req_index_i[BankBits-1:0];

  assign push_write.target_write = push_target_write_i;
  assign push_write.tag = push_tag_i;
  assign push_write.ctr = push_ctr_i;
  assign push_write.slot = push_slot_i;

  // Written row: the target comes from the shared store, and a write that keeps the target leaves
  // its SRAM idle
  for (genvar bank = 0; bank < Banks; bank++) begin : g_write
    assign write_row[bank].word.valid = 1'b1;
    assign write_row[bank].word.tag = issue_data[bank].tag;
    assign write_row[bank].word.ctr = issue_data[bank].ctr;
    assign write_row[bank].target = slot_target_i[issue_data[bank].slot];
    assign write_lanes[bank] = {issue_data[bank].target_write, 1'b1};

    assign bank_slot_done[bank] = (!sweep && issue_valid[bank] && issue_data[bank].target_write) ?
        Slots'(1) << issue_data[bank].slot : '0;
    for (genvar kill = 0; kill < 2; kill++) begin : g_kill
      assign bank_slot_done_kill[kill][bank] = (!sweep && issue_valid_kill[kill][bank] &&
          issue_data[bank].target_write) ? Slots'(1) << issue_data[bank].slot : '0;
    end
  end

  sq_pred_array #(
      .Cfg     (Cfg),
      .row_t   (ind_row_t),
      .entry_t (entry_write_t),
      .Rows    (Rows),
      .Rmw     (1'b0),
      .Lanes   (2),
      .LaneBits(LaneBits)
  ) u_array (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pred_valid_i (req_valid_i),
      .pred_kill_i  (req_kill_i),
      .pred_bank_i  (pred_bank),
      .pred_row_i   (req_index_i[IndexBits-1:BankBits]),
      .pred_read_o  (bank_pred_read),
      .rdata_o      (rdata),
      .push_valid_i (push_valid_i),
      .push_bank_i  (push_index_i[BankBits-1:0]),
      .push_row_i   (push_index_i[IndexBits-1:BankBits]),
      .push_entry_i (push_write),
      .push_drop_o  (push_drop_o),
      .push_drop_kill_o(push_drop_kill_o),
      .issue_valid_o(issue_valid),
      .issue_valid_kill_o(issue_valid_kill),
      .issue_write_o(issue_write),
      .issue_row_o  (issue_row),
      .issue_entry_o(issue_data),
      .write_row_i  (write_row),
      .write_lanes_i(write_lanes),
      .rmw_valid_o  (rmw_valid),
      .rmw_entry_o  (rmw_data),
      .rmw_entry_i  ('0),
      .count_o      (queue_count),
      .aged_o       (aged_o),
      .sweep_o      (sweep)
  );

  assign busy_o = sweep;

  // Target slots released
  always_comb begin
    slot_done_o = '0;
    slot_done_kill_o = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      slot_done_o = slot_done_o | bank_slot_done[bank];
      for (int unsigned kill = 0; kill < 2; kill++) begin
        slot_done_kill_o[kill] = slot_done_kill_o[kill] | bank_slot_done_kill[kill][bank];
      end
    end
  end

  // S1 tag compare
  logic read_q;
  logic [BankBits-1:0] bank_q;
  logic [IndTagBits-1:0] tag_q;
  logic [BankBits-1:0] bank_d;
  logic [IndTagBits-1:0] tag_d;
  tag_word_t read_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= req_valid_i && !req_kill_i;
    end
  end

  // Late kill last, because the back-end redirect arrives late
  assign bank_d = req_valid_i ? pred_bank : bank_q;
  assign tag_d  = req_valid_i ? req_tag_i : tag_q;

  always_ff @(posedge clk_i) begin
    if (!req_kill_i) begin
      bank_q <= bank_d;
      tag_q  <= tag_d;
    end
  end

  assign read_word = rdata[bank_q].word;
  assign resp_read_o = read_q;
  assign resp_hit_o = read_q && read_word.valid && read_word.tag == tag_q;
  assign resp_free_o = read_q && (!read_word.valid || read_word.ctr == '0);
  assign resp_ctr_o = read_q ? read_word.ctr : '0;
  assign resp_target_o = read_q ? rdata[bank_q].target : '0;

  logic unused_queue;
  assign unused_queue = ^{bank_pred_read, issue_row, rmw_data, queue_count};

  // Assertions
  a_plain_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue_valid & ~issue_write) == '0 && rmw_valid == '0)
  else $error("indirect queue issued a read");

  a_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q |-> !$isunknown(read_word))
  else $error("indirect table read returned unknown data");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid_i, req_kill_i, push_valid_i, push_drop_o, busy_o, resp_read_o}
  ))
  else $error("unknown control on indirect table ports");

endmodule
