// One statistical-corrector table: PredBanks single-port banks of ScRows rows, each row holding
// two counters for each branch slot. The caller hashes the index, and the row of the read bank
// comes back in S1. Counter changes from commit are read-modify-writes through the table's own
// update queue, which also walks the reset sweep.
module sq_sc_table
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    localparam int unsigned BankBits = $clog2(Cfg.PredBanks),
    localparam int unsigned RowBits = $clog2(Cfg.ScRows)
) (
    input logic clk_i,
    input logic rst_ni,

    // Prediction read (S0), made when requested and not killed, and row (S1), counters as
    // [slot][column]
    input  logic                                    req_valid_i,
    input  logic                                    req_kill_i,
    input  logic [BankBits-1:0]                     req_bank_i,
    input  logic [ RowBits-1:0]                     req_row_i,
    output logic                                    resp_valid_o,
    output logic [         1:0][1:0][ScCtrBits-1:0] resp_ctr_o,

    // Counter change of a committed block, per slot
    input  logic                upd_valid_i,
    input  logic [BankBits-1:0] upd_bank_i,
    input  logic [ RowBits-1:0] upd_row_i,
    input  logic [         1:0] upd_train_i,
    input  logic [         1:0] upd_column_i,
    input  logic [         1:0] upd_taken_i,
    output logic                upd_drop_o,
    output logic [         1:0] upd_drop_kill_o,

    // Reset sweep and aged update
    output logic sweep_o,
    output logic aged_o
);

  localparam int unsigned Banks = Cfg.PredBanks;
  localparam int unsigned Rows = Cfg.ScRows;

  typedef logic signed [ScCtrBits-1:0] sc_ctr_t;
  typedef sc_ctr_t [1:0][1:0] sc_row_t;

  typedef struct packed {
    logic [1:0] train;
    logic [1:0] column;
    logic [1:0] taken;
  } sc_change_t;

  localparam int unsigned DataBits = $bits(sc_row_t);
  localparam int unsigned ChangeBits = $bits(sc_change_t);
  localparam sc_ctr_t CtrMax = {1'b0, {(ScCtrBits - 1) {1'b1}}};
  localparam sc_ctr_t CtrMin = {1'b1, {(ScCtrBits - 1) {1'b0}}};

  // Update queue and banks
  logic sweep;
  logic pred_read;
  sc_change_t upd_change;
  logic push_drop;
  logic [1:0] push_drop_kill;
  logic [Banks-1:0] issue_valid;
  logic [1:0][Banks-1:0] issue_valid_kill;
  logic [Banks-1:0] issue_write;
  logic [Banks-1:0][RowBits-1:0] issue_row;
  logic [Banks-1:0][DataBits-1:0] issue_data;
  logic [Banks-1:0] rmw_valid;
  logic [Banks-1:0][DataBits-1:0] rmw_data;
  logic [Banks-1:0][DataBits-1:0] rmw_wdata;
  logic [$clog2(Cfg.UpdQueueDepth+1)-1:0] queue_count;
  sc_row_t [Banks-1:0] rdata;
  logic [Banks-1:0] bank_pred_read;

  assign pred_read = req_valid_i && !sweep;
  assign sweep_o = sweep;
  assign upd_drop_o = upd_valid_i && push_drop;
  assign upd_drop_kill_o = {upd_valid_i && push_drop_kill[1], upd_valid_i && push_drop_kill[0]};

  always_comb begin
    upd_change.train  = upd_train_i;
    upd_change.column = upd_column_i;
    upd_change.taken  = upd_taken_i;
  end

  sq_pred_array #(
      .Cfg  (Cfg),
      .row_t(sc_row_t),
      .Rows (Rows),
      .Rmw  (1'b1)
  ) u_array (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pred_valid_i (pred_read),
      .pred_kill_i  (req_kill_i),
      .pred_bank_i  (req_bank_i),
      .pred_row_i   (req_row_i),
      .pred_read_o  (bank_pred_read),
      .rdata_o      (rdata),
      .push_valid_i (upd_valid_i),
      .push_bank_i  (upd_bank_i),
      .push_row_i   (upd_row_i),
      .push_entry_i (DataBits'(upd_change)),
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

  // Counter change on the row read in the previous cycle, with the other counters written back
  // as read
  for (genvar bank = 0; bank < Banks; bank++) begin : g_modify
    sc_change_t change;
    sc_row_t row;

    assign change = sc_change_t'(rmw_data[bank][ChangeBits-1:0]);

    always_comb begin
      row = rdata[bank];
      for (int unsigned slot = 0; slot < 2; slot++) begin
        sc_ctr_t ctr;
        ctr = rdata[bank][slot][change.column[slot]];
        if (change.train[slot]) begin
          if (change.taken[slot] && ctr != CtrMax) begin
            row[slot][change.column[slot]] = ctr + 1'b1;
          end else if (!change.taken[slot] && ctr != CtrMin) begin
            row[slot][change.column[slot]] = ctr - 1'b1;
          end
        end
      end
    end

    assign rmw_wdata[bank] = DataBits'(row);
  end

  // S1: one-hot bank select from a flop, so the row mux is one and-or level ahead of the sums
  logic [Banks-1:0] resp_read_q;
  sc_row_t resp_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_read_q <= '0;
    end else begin
      resp_read_q <= bank_pred_read;
    end
  end

  always_comb begin
    resp_row = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      resp_row = resp_row | (rdata[bank] & {DataBits{resp_read_q[bank]}});
    end
  end

  assign resp_valid_o = resp_read_q != '0;
  assign resp_ctr_o   = resp_row;

  logic unused_queue;
  assign unused_queue = ^{issue_valid, issue_valid_kill, issue_write, issue_row, queue_count};

  // Assertions
  a_change_has_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_i |-> upd_train_i != '0)
  else $error("corrector table change without a trained slot");

  a_one_bank_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(resp_read_q))
  else $error("corrector table read more than one bank for a prediction");

  a_read_answers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_read && !req_kill_i |=> resp_valid_o)
  else $error("corrector table read without a row in the next cycle");

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_checks
    a_rmw_data_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rmw_valid[bank] |-> !$isunknown(
        rmw_data[bank]
    ))
    else $error("corrector table bank %0d read-modify-write with unknown change", bank);
  end

  a_resp_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_o |-> !$isunknown(resp_row))
  else $error("corrector table answered with unknown data");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid_i, req_kill_i, upd_valid_i, resp_valid_o, upd_drop_o, sweep_o, aged_o}
  ))
  else $error("unknown control in a corrector table");

endmodule
