// Commit-update queue of one banked predictor array.
// Entries are kept in age order (slot 0 oldest, collapsing on removal) and one of them takes a
// port cycle of its bank per cycle: the oldest entry that has waited UpdMaxWait cycles, else the
// oldest entry whose bank the prediction does not read. Entries for one row stay in order because
// an entry never issues while an older entry of the same row is queued. With Rmw set, an entry
// first reads its row, takes the modified row from the array in the cycle after, then writes it.
// After reset the queue also walks every row once for the array's clearing sweep, and drops the
// updates that arrive meanwhile.
module sq_pred_updq
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    parameter int unsigned RowBits = 8,
    parameter int unsigned DataBits = 32,
    parameter bit Rmw = 1'b0,
    localparam int unsigned Depth = Cfg.UpdQueueDepth,
    localparam int unsigned BankBits = $clog2(Cfg.PredBanks),
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Incoming update
    input  logic                push_valid_i,
    input  logic [BankBits-1:0] push_bank_i,
    input  logic [ RowBits-1:0] push_row_i,
    input  logic [DataBits-1:0] push_data_i,
    output logic                push_drop_o,

    // Prediction read of this cycle
    input  logic                pred_valid_i,
    input  logic [BankBits-1:0] pred_bank_i,
    output logic                pred_grant_o,

    // Array access
    output logic                issue_valid_o,
    output logic                issue_write_o,
    output logic [BankBits-1:0] issue_bank_o,
    output logic [ RowBits-1:0] issue_row_o,
    output logic [DataBits-1:0] issue_data_o,

    // Read-modify-write: row read in the previous cycle
    output logic                rmw_valid_o,
    output logic [BankBits-1:0] rmw_bank_o,
    output logic [DataBits-1:0] rmw_data_o,
    input  logic [DataBits-1:0] rmw_wdata_i,

    output logic [CountBits-1:0] count_o,

    // Reset sweep of the array, one row of every bank per cycle
    output logic               sweep_o,
    output logic [RowBits-1:0] sweep_row_o
);

  localparam int unsigned MaxWait = Cfg.UpdMaxWait;
  localparam int unsigned WaitBits = $clog2(MaxWait + 1);
  localparam int unsigned IdxBits = (Depth > 1) ? $clog2(Depth) : 1;

  typedef enum logic [1:0] {
    StateRead    = 2'd0,
    StateReading = 2'd1,
    StateWrite   = 2'd2
  } entry_state_e;

  // Reset sweep
  logic sweep_q;
  logic [RowBits-1:0] sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == '1) sweep_q <= 1'b0;
    end
  end

  assign sweep_o = sweep_q;
  assign sweep_row_o = sweep_row_q;

  // Entry storage, slot 0 oldest
  logic [Depth-1:0] valid_q;
  entry_state_e [Depth-1:0] state_q;
  logic [Depth-1:0][WaitBits-1:0] wait_q;
  logic [Depth-1:0][BankBits-1:0] bank_q;
  logic [Depth-1:0][RowBits-1:0] row_q;
  logic [Depth-1:0][DataBits-1:0] data_q;

  logic [Depth-1:0] valid_d;
  entry_state_e [Depth-1:0] state_d;
  logic [Depth-1:0][WaitBits-1:0] wait_d;
  logic [Depth-1:0][BankBits-1:0] bank_d;
  logic [Depth-1:0][RowBits-1:0] row_d;
  logic [Depth-1:0][DataBits-1:0] data_d;

  // Eligibility
  logic [Depth-1:0] older_same_row;
  logic [Depth-1:0] ready;
  logic [Depth-1:0] aged;
  logic [Depth-1:0] free;
  logic [Depth-1:0] reading;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      older_same_row[slot] = 1'b0;
      for (int unsigned older = 0; older < slot; older++) begin
        if (valid_q[older] && bank_q[older] == bank_q[slot] && row_q[older] == row_q[slot]) begin
          older_same_row[slot] = 1'b1;
        end
      end
      reading[slot] = valid_q[slot] && state_q[slot] == StateReading;
      // Plain writes of one row share a bank and leave in age order without the row check
      ready[slot] = valid_q[slot] && state_q[slot] != StateReading && !(Rmw && older_same_row[slot]);
      aged[slot] = ready[slot] && wait_q[slot] == WaitBits'(MaxWait);
      free[slot] = ready[slot] && !(pred_valid_i && bank_q[slot] == pred_bank_i);
    end
  end

  // Issue select
  logic [IdxBits-1:0] sel;
  logic sel_valid;
  logic sel_aged;

  always_comb begin
    sel = '0;
    sel_valid = 1'b0;
    sel_aged = 1'b0;
    for (int slot = Depth - 1; slot >= 0; slot--) begin
      if (free[slot]) begin
        sel = IdxBits'(slot);
        sel_valid = 1'b1;
      end
    end
    for (int slot = Depth - 1; slot >= 0; slot--) begin
      if (aged[slot]) begin
        sel = IdxBits'(slot);
        sel_valid = 1'b1;
        sel_aged = 1'b1;
      end
    end
  end

  assign issue_valid_o = sel_valid;
  assign issue_write_o = !Rmw || state_q[sel] == StateWrite;
  assign issue_bank_o  = bank_q[sel];
  assign issue_row_o   = row_q[sel];
  assign issue_data_o  = data_q[sel];
  assign pred_grant_o  = !(sel_valid && pred_valid_i && bank_q[sel] == pred_bank_i);

  // Row read in the previous cycle
  always_comb begin
    rmw_valid_o = 1'b0;
    rmw_bank_o  = '0;
    rmw_data_o  = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (reading[slot]) begin
        rmw_valid_o = 1'b1;
        rmw_bank_o  = bank_q[slot];
        rmw_data_o  = data_q[slot];
      end
    end
  end

  // Next state: phase changes, removal with collapse, then push
  logic remove;
  logic [Depth-1:0] mod_valid;
  logic [Depth-1:0] mid_valid;
  entry_state_e [Depth-1:0] mod_state;
  logic [Depth-1:0][WaitBits-1:0] mod_wait;
  logic [Depth-1:0][DataBits-1:0] mod_data;
  logic push_accept;

  assign remove = sel_valid && issue_write_o;

  always_comb begin
    mod_valid = valid_q;
    mod_state = state_q;
    mod_wait  = wait_q;
    mod_data  = data_q;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (sel_valid && sel == IdxBits'(slot)) begin
        if (issue_write_o) begin
          mod_valid[slot] = 1'b0;
        end else begin
          mod_state[slot] = StateReading;
          mod_wait[slot]  = '0;
        end
      end else if (reading[slot]) begin
        mod_state[slot] = StateWrite;
        mod_wait[slot]  = '0;
        mod_data[slot]  = rmw_wdata_i;
      end else if (ready[slot] && wait_q[slot] != WaitBits'(MaxWait)) begin
        mod_wait[slot] = wait_q[slot] + 1'b1;
      end
    end

    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (remove && IdxBits'(slot) >= sel) begin
        if (slot + 1 < Depth) begin
          mid_valid[slot] = mod_valid[slot+1];
          state_d[slot]   = mod_state[slot+1];
          wait_d[slot]    = mod_wait[slot+1];
          bank_d[slot]    = bank_q[slot+1];
          row_d[slot]     = row_q[slot+1];
          data_d[slot]    = mod_data[slot+1];
        end else begin
          mid_valid[slot] = 1'b0;
          state_d[slot]   = mod_state[slot];
          wait_d[slot]    = mod_wait[slot];
          bank_d[slot]    = bank_q[slot];
          row_d[slot]     = row_q[slot];
          data_d[slot]    = mod_data[slot];
        end
      end else begin
        mid_valid[slot] = mod_valid[slot];
        state_d[slot]   = mod_state[slot];
        wait_d[slot]    = mod_wait[slot];
        bank_d[slot]    = bank_q[slot];
        row_d[slot]     = row_q[slot];
        data_d[slot]    = mod_data[slot];
      end
    end

    // Push into the first free slot
    valid_d = mid_valid;
    push_accept = push_valid_i && !sweep_q && !mid_valid[Depth-1];
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (push_accept && !mid_valid[slot] && (slot == 0 || mid_valid[(slot>0)?slot-1 : 0])) begin
        valid_d[slot] = 1'b1;
        state_d[slot] = Rmw ? StateRead : StateWrite;
        wait_d[slot]  = '0;
        bank_d[slot]  = push_bank_i;
        row_d[slot]   = push_row_i;
        data_d[slot]  = push_data_i;
      end
    end
  end

  assign push_drop_o = push_valid_i && !push_accept;

  always_comb begin
    count_o = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      count_o = count_o + CountBits'(valid_q[slot]);
    end
  end

  // Control flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      state_q <= {Depth{StateRead}};
      wait_q  <= '0;
    end else begin
      valid_q <= valid_d;
      state_q <= state_d;
      wait_q  <= wait_d;
    end
  end

  // Payload flops
  always_ff @(posedge clk_i) begin
    bank_q <= bank_d;
    row_q  <= row_d;
    data_q <= data_d;
  end

  // Assertions
  logic [Depth-1:0] valid_gaps;
  logic [Depth-1:0] wait_over;
  always_comb begin
    valid_gaps = '0;
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (slot > 0) valid_gaps[slot] = valid_q[slot] && !valid_q[(slot>0)?slot-1 : 0];
      wait_over[slot] = valid_q[slot] && wait_q[slot] > WaitBits'(MaxWait);
    end
  end

  a_packed_from_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_gaps == '0)
  else $error("update queue holes between entries: %b", valid_q);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= CountBits'(Depth))
  else $error("update queue count %0d over depth", count_o);

  a_drop_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_drop_o |-> sweep_q || ((count_o == CountBits'(Depth)) && !remove))
  else $error("update dropped with a free queue slot outside the sweep");

  a_same_row_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_o |-> !older_same_row[sel])
  else $error("update issued ahead of an older update of the same row");

  a_issue_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_o |-> valid_q[sel] && state_q[sel] != StateReading)
  else $error("update issued from an empty or reading slot");

  a_one_reading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(reading))
  else $error("more than one row read in flight");

  a_read_then_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_o && !issue_write_o |=> rmw_valid_o)
  else $error("row read without a capture in the next cycle");

  if (!Rmw) begin : g_plain_check
    a_plain_writes :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rmw_valid_o && issue_write_o)
    else $error("read-modify-write state in a plain-write queue");
  end

  a_steal_only_aged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pred_grant_o |-> sel_aged)
  else $error("prediction read refused for an update that had not waited");

  a_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_over == '0)
  else $error("update wait counter past its limit");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {valid_q, push_valid_i, pred_valid_i, issue_valid_o, rmw_valid_o, push_drop_o}
  ))
  else $error("unknown valid in update queue");

endmodule
