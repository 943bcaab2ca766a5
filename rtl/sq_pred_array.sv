// Banked predictor array behind one update queue.
// Every bank is one row of single-port SRAMs (the lanes of the row) on a shared address. In a cycle
// a bank serves the reset sweep, else the update that the queue issues to it, else the prediction
// read, and the queue never issues to the bank that the prediction reads. A read or the sweep
// takes every lane, and an issued write takes only the lanes that the table asks for. The read
// comes as an early request and a late kill, and every bank builds its address and requests for
// both values of the kill, so that the kill only picks between them.
module sq_pred_array
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    parameter type row_t = logic [31:0],
    parameter type entry_t = row_t,
    parameter int unsigned Rows = 64,
    parameter int unsigned Banks = Cfg.PredBanks,
    parameter int unsigned Depth = Cfg.UpdQueueDepth,
    parameter bit Rmw = 1'b1,
    parameter int unsigned Lanes = 1,
    parameter int unsigned LaneBits[Lanes] = '{default: $bits(row_t) / Lanes},
    localparam int unsigned BankBits = $clog2(Banks),
    localparam int unsigned RowBits = $clog2(Rows),
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Prediction read (S0), made when requested and not killed, never during the sweep, and the
    // rows read (S1)
    input  logic                pred_valid_i,
    input  logic                pred_kill_i,
    input  logic [BankBits-1:0] pred_bank_i,
    input  logic [ RowBits-1:0] pred_row_i,
    output logic [   Banks-1:0] pred_read_o,
    output row_t [   Banks-1:0] rdata_o,

    // Update into the queue
    input  logic                  push_valid_i,
    input  logic   [BankBits-1:0] push_bank_i,
    input  logic   [ RowBits-1:0] push_row_i,
    input  entry_t                push_entry_i,
    output logic                  push_drop_o,
    output logic   [         1:0] push_drop_kill_o,

    // Issued update, also for either value of the kill, and the row and lanes that it writes
    output logic   [Banks-1:0]              issue_valid_o,
    output logic   [    1:0][Banks-1:0]     issue_valid_kill_o,
    output logic   [Banks-1:0]              issue_write_o,
    output logic   [Banks-1:0][RowBits-1:0] issue_row_o,
    output entry_t [Banks-1:0]              issue_entry_o,
    input  row_t   [Banks-1:0]              write_row_i,
    input  logic   [Banks-1:0][  Lanes-1:0] write_lanes_i,

    // Read-modify-write: entry whose row was read in the previous cycle, and its write
    output logic   [Banks-1:0] rmw_valid_o,
    output entry_t [Banks-1:0] rmw_entry_o,
    input  entry_t [Banks-1:0] rmw_entry_i,

    output logic [CountBits-1:0] count_o,
    output logic                 aged_o,
    output logic                 sweep_o
);

  localparam int unsigned RowWidth = $bits(row_t);
  localparam int unsigned EntryBits = $bits(entry_t);

  // Queue configuration with this array's banks and depth
  function automatic sq_cfg_t queue_cfg();
    sq_cfg_t cfg;
    cfg = Cfg;
    cfg.PredBanks = Banks;
    cfg.UpdQueueDepth = Depth;
    return cfg;
  endfunction

  localparam sq_cfg_t QueueCfg = queue_cfg();

  function automatic int unsigned lane_lsb(input int unsigned lane);
    int unsigned lsb;
    lsb = 0;
    for (int unsigned below = 0; below < lane; below++) lsb += LaneBits[below];
    return lsb;
  endfunction

  if (lane_lsb(Lanes) != RowWidth) begin : g_lane_width_check
    $error("predictor array lanes cover %0d bits of a %0d-bit row", lane_lsb(Lanes), RowWidth);
  end

  // Update queue, which also walks the reset sweep
  logic [RowBits-1:0] sweep_row;

  sq_pred_updq #(
      .Cfg     (QueueCfg),
      .RowBits (RowBits),
      .DataBits(EntryBits),
      .Rmw     (Rmw)
  ) u_updq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid_i),
      .push_bank_i  (push_bank_i),
      .push_row_i   (push_row_i),
      .push_data_i  (push_entry_i),
      .push_drop_o  (push_drop_o),
      .push_drop_kill_o(push_drop_kill_o),
      .pred_valid_i (pred_valid_i),
      .pred_kill_i  (pred_kill_i),
      .pred_bank_i  (pred_bank_i),
      .aged_o       (aged_o),
      .issue_valid_o(issue_valid_o),
      .issue_valid_kill_o(issue_valid_kill_o),
      .issue_write_o(issue_write_o),
      .issue_row_o  (issue_row_o),
      .issue_data_o (issue_entry_o),
      .rmw_valid_o  (rmw_valid_o),
      .rmw_data_o   (rmw_entry_o),
      .rmw_wdata_i  (rmw_entry_i),
      .count_o      (count_o),
      .sweep_o      (sweep_o),
      .sweep_row_o  (sweep_row)
  );

  // Banks
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic pred_bank;
    logic [1:0][RowBits-1:0] addr_kill;
    logic [1:0] write_kill;
    logic [RowBits-1:0] addr;
    logic write;
    logic [RowWidth-1:0] wdata;
    logic [RowWidth-1:0] rdata;

    assign pred_bank = pred_valid_i && pred_bank_i == BankBits'(bank);
    assign pred_read_o[bank] = pred_bank && !pred_kill_i;

    for (genvar kill = 0; kill < 2; kill++) begin : g_kill
      assign addr_kill[kill] = sweep_o ? sweep_row :
          (issue_valid_kill_o[kill][bank] ? issue_row_o[bank] : pred_row_i);
      assign write_kill[kill] = sweep_o || (issue_valid_kill_o[kill][bank] && issue_write_o[bank]);
    end

    // Late kill last, because the back-end redirect arrives late
    assign addr = pred_kill_i ? addr_kill[1] : addr_kill[0];
    assign write = pred_kill_i ? write_kill[1] : write_kill[0];
    assign wdata = sweep_o ? '0 : write_row_i[bank];

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      localparam int unsigned Lsb = lane_lsb(lane);
      logic [1:0] req_kill;
      logic req;

      assign req_kill[0] = sweep_o || pred_bank ||
          (issue_valid_kill_o[0][bank] && (!issue_write_o[bank] || write_lanes_i[bank][lane]));
      assign req_kill[1] = sweep_o ||
          (issue_valid_kill_o[1][bank] && (!issue_write_o[bank] || write_lanes_i[bank][lane]));
      assign req = pred_kill_i ? req_kill[1] : req_kill[0];

      sq_sram_sp #(
          .Depth(Rows),
          .Width(LaneBits[lane])
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (req),
          .we_i   (write),
          .addr_i (addr),
          .wdata_i(wdata[Lsb+:LaneBits[lane]]),
          .rdata_o(rdata[Lsb+:LaneBits[lane]])
      );
    end

    assign rdata_o[bank] = row_t'(rdata);
  end

  // Assertions
  a_one_access_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pred_read_o & issue_valid_o) == '0)
  else $error("%m: bank read by prediction and update in one cycle");

  a_sweep_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_o |-> !pred_valid_i && issue_valid_o == '0)
  else $error("%m: array access during the reset sweep");

  a_drop_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_drop_o |-> sweep_o || count_o == CountBits'(Depth))
  else $error("%m: update dropped with room in the queue");

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_check
    a_rmw_data_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rmw_valid_o[bank] |-> !$isunknown(
        rdata_o[bank]
    ))
    else $error("%m: bank %0d row read returned unknown data", bank);
  end

endmodule
