// One TAGE tagged table: TageRows rows of two branch slots {tag, signed counter, useful}, split
// into PredBanks single-port banks by the low index bits. A prediction hashes the PC with this
// table's folds in S0 and compares the tag of both slots in S1. Row changes from commit are
// read-modify-writes through the table's own update queue, which also walks the reset sweep, and
// an aging walk pushes one useful-bit clear per row through the same queue.
module sq_tage_table
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    parameter int unsigned Table = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Prediction read (S0), made when requested and not killed, and answer (S1)
    input  logic                                                  req_valid_i,
    input  logic                                                  req_kill_i,
    input  sq_vaddr_t                                             req_pc_i,
    input  logic      [$clog2(Cfg.TageRows)-1:0]                  req_fold_idx_i,
    input  logic      [         TageTagBits-1:0]                  req_fold_tag0_i,
    input  logic      [         TageTagBits-2:0]                  req_fold_tag1_i,
    output logic                                                  resp_valid_o,
    output logic      [                     1:0]                  resp_hit_o,
    output logic      [                     1:0][TageCtrBits-1:0] resp_ctr_o,
    output logic      [                     1:0]                  resp_useful_o,

    // Row change of a committed block, per slot
    input  logic                                 upd_valid_i,
    input  sq_vaddr_t                            upd_pc_i,
    input  logic      [$clog2(Cfg.TageRows)-1:0] upd_fold_idx_i,
    input  logic      [         TageTagBits-1:0] upd_fold_tag0_i,
    input  logic      [         TageTagBits-2:0] upd_fold_tag1_i,
    input  logic      [                     1:0] upd_train_i,
    input  logic      [                     1:0] upd_alloc_i,
    input  logic      [                     1:0] upd_set_useful_i,
    input  logic      [                     1:0] upd_clear_useful_i,
    input  logic      [                     1:0] upd_taken_i,
    output logic                                 upd_drop_o,

    // Useful-bit aging and reset sweep
    input  logic age_start_i,
    output logic sweep_o,
    output logic aged_o
);

  localparam int unsigned Banks = Cfg.PredBanks;
  localparam int unsigned IndexBits = $clog2(Cfg.TageRows);
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned RowBits = IndexBits - BankBits;
  localparam int unsigned Rows = Cfg.TageRows / Banks;
  localparam int unsigned Depth = Cfg.UpdQueueDepth;
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned AgeRoom = Depth / 2;

  typedef struct packed {
    logic [TageTagBits-1:0] tag;
    logic signed [TageCtrBits-1:0] ctr;
    logic useful;
  } tage_slot_t;

  typedef tage_slot_t [1:0] tage_row_t;

  // Queued change of one row; both slots share the tag of the block
  typedef struct packed {
    logic [TageTagBits-1:0] tag;
    logic [1:0] train;
    logic [1:0] alloc;
    logic [1:0] set_useful;
    logic [1:0] clear_useful;
    logic [1:0] taken;
  } tage_change_t;

  localparam int unsigned DataBits = $bits(tage_row_t);
  localparam int unsigned ChangeBits = $bits(tage_change_t);
  localparam logic signed [TageCtrBits-1:0] CtrMax = {1'b0, {(TageCtrBits - 1) {1'b1}}};
  localparam logic signed [TageCtrBits-1:0] CtrMin = {1'b1, {(TageCtrBits - 1) {1'b0}}};

  // Index and tag hashes of a halfword address
  function automatic logic [IndexBits-1:0] hash_index(input logic [VaddrBits-2:0] addr,
                                                      input logic [IndexBits-1:0] fold_idx);
    return IndexBits'(sq_chunk_fold(addr, IndexBits)) ^ fold_idx;
  endfunction

  function automatic logic [TageTagBits-1:0] hash_tag(input logic [VaddrBits-2:0] addr,
                                                      input logic [TageTagBits-1:0] fold_tag0,
                                                      input logic [TageTagBits-2:0] fold_tag1);
    return TageTagBits'(sq_chunk_fold(addr >> IndexBits, TageTagBits)) ^ fold_tag0 ^
        {fold_tag1, 1'b0};
  endfunction

  logic unused_pc;
  assign unused_pc = ^{req_pc_i[0], upd_pc_i[0]};

  // Reset sweep, walked by the update queue
  logic sweep;

  assign sweep_o = sweep;

  // Prediction hash
  logic [IndexBits-1:0] pred_index;
  logic [TageTagBits-1:0] pred_tag;
  logic [BankBits-1:0] pred_bank;
  logic [RowBits-1:0] pred_row;
  logic pred_read;

  assign pred_index = hash_index(req_pc_i[VaddrBits-1:1], req_fold_idx_i);
  assign pred_tag   = hash_tag(req_pc_i[VaddrBits-1:1], req_fold_tag0_i, req_fold_tag1_i);
  assign pred_bank  = pred_index[BankBits-1:0];
  assign pred_row   = pred_index[IndexBits-1:BankBits];
  assign pred_read  = req_valid_i && !sweep;

  // Update hash and change
  logic [IndexBits-1:0] upd_index;
  tage_change_t upd_change;

  assign upd_index = hash_index(upd_pc_i[VaddrBits-1:1], upd_fold_idx_i);

  always_comb begin
    upd_change.tag = hash_tag(upd_pc_i[VaddrBits-1:1], upd_fold_tag0_i, upd_fold_tag1_i);
    upd_change.train = upd_train_i;
    upd_change.alloc = upd_alloc_i;
    upd_change.set_useful = upd_set_useful_i;
    upd_change.clear_useful = upd_clear_useful_i;
    upd_change.taken = upd_taken_i;
  end

  // Aging walk: one row per push, banks rotating, only while the queue has room to spare so that
  // commit changes are not dropped because of it
  logic age_active_q;
  logic [IndexBits-1:0] age_index_q;
  logic age_push;
  logic [CountBits-1:0] queue_count;
  tage_change_t age_change;

  assign age_push = age_active_q && !upd_valid_i && !sweep && queue_count < CountBits'(AgeRoom);

  always_comb begin
    age_change = '0;
    age_change.clear_useful = 2'b11;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_active_q <= 1'b0;
      age_index_q  <= '0;
    end else if (age_start_i) begin
      age_active_q <= 1'b1;
      age_index_q  <= '0;
    end else if (age_push) begin
      age_index_q <= age_index_q + 1'b1;
      if (age_index_q == '1) age_active_q <= 1'b0;
    end
  end

  // Update queue and banks
  logic push_valid;
  logic [BankBits-1:0] push_bank;
  logic [RowBits-1:0] push_row;
  logic [DataBits-1:0] push_data;
  logic push_drop;
  logic [Banks-1:0] issue_valid;
  logic [1:0][Banks-1:0] issue_valid_kill;
  logic [Banks-1:0] issue_write;
  logic [Banks-1:0][RowBits-1:0] issue_row;
  logic [Banks-1:0][DataBits-1:0] issue_data;
  logic [Banks-1:0] rmw_valid;
  logic [Banks-1:0][DataBits-1:0] rmw_data;
  logic [Banks-1:0][DataBits-1:0] rmw_wdata;
  tage_row_t [Banks-1:0] rdata;
  logic [Banks-1:0] bank_pred_read;

  logic [IndexBits-1:0] push_index;

  assign push_valid = upd_valid_i || age_push;
  assign push_index = upd_valid_i ? upd_index : age_index_q;
  assign push_bank  = push_index[BankBits-1:0];
  assign push_row   = push_index[IndexBits-1:BankBits];
  assign push_data  = DataBits'(upd_valid_i ? upd_change : age_change);

  // The drop is reported a cycle late from a flop, because the queue decides it behind the
  // prediction's bank and the commit change logic. The late kill picks last, because the back-end
  // redirect arrives late.
  logic upd_drop_q;
  logic [1:0] push_drop_kill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_drop_q <= 1'b0;
    end else begin
      upd_drop_q <= req_kill_i ? upd_valid_i && push_drop_kill[1] :
          upd_valid_i && push_drop_kill[0];
    end
  end

  assign upd_drop_o = upd_drop_q;

  sq_pred_array #(
      .Cfg  (Cfg),
      .row_t(tage_row_t),
      .Rows (Rows),
      .Rmw  (1'b1)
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
      .push_bank_i  (push_bank),
      .push_row_i   (push_row),
      .push_entry_i (push_data),
      .push_drop_o  (push_drop),
      .push_drop_kill_o(push_drop_kill),
      .issue_valid_o(issue_valid),
      .issue_valid_kill_o(issue_valid_kill),
      .issue_write_o(issue_write),
      .issue_row_o  (issue_row),
      .issue_entry_o(issue_data),
      .write_row_i  (issue_data),
      .write_lanes_i('1),
      .rmw_valid_o  (rmw_valid),
      .rmw_entry_o  (rmw_data),
      .rmw_entry_i  (rmw_wdata),
      .count_o      (queue_count),
      .aged_o       (aged_o),
      .sweep_o      (sweep)
  );

  // Row change on the row read in the previous cycle. A trained slot whose tag no longer matches
  // is left alone. An allocation takes the slot unless the read finds its useful bit set, and one
  // that finds its own tag trains that entry instead. That entry was allocated by an earlier
  // mispredict of the same branch and history, committed after this block was predicted, and
  // this block would have trained it had the two not been in flight together.
  //
  // The free bits come from the prediction read, which can be many blocks older than this read.
  // A younger branch of the same row and slot would otherwise overwrite an entry that an update
  // queued ahead of it has just made useful, and the two branches would keep evicting each other.
  for (genvar bank = 0; bank < Banks; bank++) begin : g_modify
    tage_change_t change;
    tage_row_t row;

    assign change = tage_change_t'(rmw_data[bank][ChangeBits-1:0]);

    always_comb begin
      row = rdata[bank];
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (change.alloc[slot]) begin
          if (rdata[bank][slot].tag == change.tag) begin
            if (change.taken[slot] && row[slot].ctr != CtrMax) begin
              row[slot].ctr = row[slot].ctr + 1'b1;
            end else if (!change.taken[slot] && row[slot].ctr != CtrMin) begin
              row[slot].ctr = row[slot].ctr - 1'b1;
            end
          end else if (!rdata[bank][slot].useful) begin
            row[slot].tag = change.tag;
            row[slot].ctr = change.taken[slot] ? '0 : '1;
            row[slot].useful = 1'b0;
          end
        end else if (change.train[slot]) begin
          if (rdata[bank][slot].tag == change.tag) begin
            if (change.taken[slot] && row[slot].ctr != CtrMax) begin
              row[slot].ctr = row[slot].ctr + 1'b1;
            end else if (!change.taken[slot] && row[slot].ctr != CtrMin) begin
              row[slot].ctr = row[slot].ctr - 1'b1;
            end
            if (change.set_useful[slot]) row[slot].useful = 1'b1;
            if (change.clear_useful[slot]) row[slot].useful = 1'b0;
          end
        end else if (change.clear_useful[slot]) begin
          row[slot].useful = 1'b0;
        end
      end
    end

    assign rmw_wdata[bank] = DataBits'(row);
  end

  // S1: the bank select is registered one-hot, so the row mux is a single and-or level on the
  // path into the tag compares
  logic [Banks-1:0] resp_read_q;
  logic resp_valid;
  logic [TageTagBits-1:0] resp_tag_q;
  logic [TageTagBits-1:0] resp_tag;
  tage_row_t resp_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_read_q <= '0;
    end else begin
      resp_read_q <= bank_pred_read;
    end
  end

  // Late kill last, because the back-end redirect arrives late
  assign resp_tag = pred_read ? pred_tag : resp_tag_q;

  always_ff @(posedge clk_i) begin
    if (!req_kill_i) resp_tag_q <= resp_tag;
  end

  always_comb begin
    resp_row = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      resp_row = resp_row | (rdata[bank] & {DataBits{resp_read_q[bank]}});
    end
  end

  assign resp_valid   = resp_read_q != '0;
  assign resp_valid_o = resp_valid;

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      resp_hit_o[slot] = resp_valid && resp_row[slot].tag == resp_tag_q;
      resp_ctr_o[slot] = resp_row[slot].ctr;
      resp_useful_o[slot] = resp_row[slot].useful;
    end
  end

  logic unused_queue;
  assign unused_queue = ^{issue_valid, issue_valid_kill, issue_write, issue_row, rmw_valid};

  // Assertions
  a_age_never_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_push |-> !push_drop)
  else $error("TAGE table %0d aging push dropped", Table);

  a_change_has_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_valid_i |-> (upd_train_i | upd_alloc_i | upd_clear_useful_i) != '0)
  else $error("TAGE table %0d change without work", Table);

  a_useful_on_train :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_valid_i |-> (upd_set_useful_i & ~upd_train_i) == '0 &&
      (upd_set_useful_i & upd_clear_useful_i) == '0 && (upd_alloc_i & upd_train_i) == '0)
  else $error("TAGE table %0d change with conflicting slot actions", Table);

  a_resp_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid |-> !$isunknown(resp_row))
  else $error("TAGE table %0d answered with unknown data", Table);

  a_one_bank_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(resp_read_q))
  else $error("TAGE table %0d read more than one bank for a prediction", Table);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        req_valid_i,
        req_kill_i,
        upd_valid_i,
        age_start_i,
        resp_valid_o,
        upd_drop_o,
        age_active_q,
        sweep_o
      }
  ))
  else $error("unknown control in TAGE table %0d", Table);

endmodule
