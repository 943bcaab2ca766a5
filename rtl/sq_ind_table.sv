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

    // Prediction read (S0)
    input logic                  req_valid_i,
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

    // Shared target store, and the slots whose target this table wrote in this cycle
    input  logic [Slots-1:0][TargetBits-1:0] slot_target_i,
    output logic [Slots-1:0]                 slot_done_o,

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

  localparam int unsigned TagWordBits = $bits(tag_word_t);
  localparam int unsigned DataBits = $bits(entry_write_t);

  // Update queue
  logic [BankBits-1:0] pred_bank;
  entry_write_t push_write;
  logic [Banks-1:0] issue_valid;
  logic [Banks-1:0] issue_write;
  logic [Banks-1:0][RowBits-1:0] issue_row;
  logic [Banks-1:0][DataBits-1:0] issue_data;
  logic [Banks-1:0] rmw_valid;
  logic [Banks-1:0][DataBits-1:0] rmw_data;
  logic [$clog2(Cfg.UpdQueueDepth+1)-1:0] queue_count;
  logic sweep;
  logic [RowBits-1:0] sweep_row;

  assign pred_bank = req_index_i[BankBits-1:0];

  assign push_write.target_write = push_target_write_i;
  assign push_write.tag = push_tag_i;
  assign push_write.ctr = push_ctr_i;
  assign push_write.slot = push_slot_i;

  sq_pred_updq #(
      .Cfg     (Cfg),
      .RowBits (RowBits),
      .DataBits(DataBits),
      .Rmw     (1'b0)
  ) u_updq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid_i),
      .push_bank_i  (push_index_i[BankBits-1:0]),
      .push_row_i   (push_index_i[IndexBits-1:BankBits]),
      .push_data_i  (DataBits'(push_write)),
      .push_drop_o  (push_drop_o),
      .pred_valid_i (req_valid_i),
      .pred_bank_i  (pred_bank),
      .aged_o       (aged_o),
      .issue_valid_o(issue_valid),
      .issue_write_o(issue_write),
      .issue_row_o  (issue_row),
      .issue_data_o (issue_data),
      .rmw_valid_o  (rmw_valid),
      .rmw_data_o   (rmw_data),
      .rmw_wdata_i  ('0),
      .count_o      (queue_count),
      .sweep_o      (sweep),
      .sweep_row_o  (sweep_row)
  );

  assign busy_o = sweep;

  // Banks
  logic [Banks-1:0] bank_pred_read;
  tag_word_t [Banks-1:0] tag_rdata;
  logic [Banks-1:0][TargetBits-1:0] target_rdata;
  logic [Banks-1:0][Slots-1:0] bank_slot_done;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    entry_write_t write;
    tag_word_t tag_wdata;
    logic [RowBits-1:0] addr;
    logic tag_req;
    logic target_req;
    logic we;

    assign write = entry_write_t'(issue_data[bank]);
    assign bank_pred_read[bank] = req_valid_i && pred_bank == BankBits'(bank);
    assign addr = sweep ? sweep_row : (issue_valid[bank] ? issue_row[bank] :
        req_index_i[IndexBits-1:BankBits]);
    assign we = sweep || issue_valid[bank];
    assign tag_req = sweep || issue_valid[bank] || bank_pred_read[bank];
    assign target_req = sweep || (issue_valid[bank] && write.target_write) || bank_pred_read[bank];

    assign bank_slot_done[bank] = (!sweep && issue_valid[bank] && write.target_write) ?
        Slots'(1) << write.slot : '0;

    assign tag_wdata.valid = !sweep;
    assign tag_wdata.tag = sweep ? '0 : write.tag;
    assign tag_wdata.ctr = sweep ? '0 : write.ctr;

    sq_sram_sp #(
        .Depth(Rows),
        .Width(TagWordBits)
    ) u_tag (
        .clk_i  (clk_i),
        .req_i  (tag_req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(tag_wdata),
        .rdata_o(tag_rdata[bank])
    );

    sq_sram_sp #(
        .Depth(Rows),
        .Width(TargetBits)
    ) u_target (
        .clk_i  (clk_i),
        .req_i  (target_req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(sweep ? '0 : slot_target_i[write.slot]),
        .rdata_o(target_rdata[bank])
    );
  end

  // Target slots released
  always_comb begin
    slot_done_o = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      slot_done_o = slot_done_o | bank_slot_done[bank];
    end
  end

  // S1 tag compare
  logic read_q;
  logic [BankBits-1:0] bank_q;
  logic [IndTagBits-1:0] tag_q;
  tag_word_t read_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      bank_q <= pred_bank;
      tag_q  <= req_tag_i;
    end
  end

  assign read_word = tag_rdata[bank_q];
  assign resp_read_o = read_q;
  assign resp_hit_o = read_q && read_word.valid && read_word.tag == tag_q;
  assign resp_free_o = read_q && (!read_word.valid || read_word.ctr == '0);
  assign resp_ctr_o = read_q ? read_word.ctr : '0;
  assign resp_target_o = read_q ? target_rdata[bank_q] : '0;

  logic unused_queue;
  assign unused_queue = ^{issue_write, rmw_valid, rmw_data, queue_count};

  // Assertions
  a_one_access_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_pred_read & issue_valid) == '0)
  else $error("indirect bank read by prediction and update in one cycle");

  a_sweep_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep |-> bank_pred_read == '0 && issue_valid == '0)
  else $error("indirect table access during the reset sweep");

  a_plain_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issue_valid & ~issue_write) == '0 && rmw_valid == '0)
  else $error("indirect queue issued a read");

  a_drop_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_drop_o |-> sweep || queue_count == $bits(
      queue_count
  )'(Cfg.UpdQueueDepth))
  else $error("indirect update dropped with room in the queue");

  a_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q |-> !$isunknown(read_word))
  else $error("indirect table read returned unknown data");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid_i, push_valid_i, push_drop_o, busy_o, resp_read_o}
  ))
  else $error("unknown control on indirect table ports");

endmodule
