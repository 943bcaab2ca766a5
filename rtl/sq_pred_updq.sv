// Commit-update queue of one banked predictor array.
// An entry stays in the slot that it was pushed into until it retires, and an age matrix orders
// the slots. Every bank that the prediction does not read takes its oldest ready entry, so updates
// to different banks retire in parallel. An entry that has waited UpdMaxWait cycles raises aged_o,
// and the owner holds S0 so that the entry finds its bank free, except in one or two cycles after a
// redirect, where the aged entry may yield its bank to the prediction and wait for the next cycle
// without a read. With Rmw set an entry reads its row, takes the modified row from the array in
// the next cycle and writes it later. After reset the queue walks every row once for the clearing
// sweep of the array, and drops the updates that arrive meanwhile. The prediction read comes as an
// early request and a late kill, and the queue builds its next state for both values of the kill
// and lets the kill pick.
module sq_pred_updq
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    parameter int unsigned RowBits = 8,
    parameter int unsigned DataBits = 32,
    parameter bit Rmw = 1'b0,
    localparam int unsigned Banks = Cfg.PredBanks,
    localparam int unsigned BankBits = $clog2(Banks),
    localparam int unsigned CountBits = $clog2(Cfg.UpdQueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Incoming update
    input  logic                push_valid_i,
    input  logic [BankBits-1:0] push_bank_i,
    input  logic [ RowBits-1:0] push_row_i,
    input  logic [DataBits-1:0] push_data_i,
    output logic                push_drop_o,
    output logic [         1:0] push_drop_kill_o,

    // Prediction read, made when requested and not killed, and while aged_o is set only when one
    // of the two cycles before had none
    input  logic                pred_valid_i,
    input  logic                pred_kill_i,
    input  logic [BankBits-1:0] pred_bank_i,
    output logic                aged_o,

    // Array access, one per bank, and the issue for either value of the kill
    output logic [Banks-1:0]               issue_valid_o,
    output logic [    1:0][   Banks-1:0]   issue_valid_kill_o,
    output logic [Banks-1:0]               issue_write_o,
    output logic [Banks-1:0][ RowBits-1:0] issue_row_o,
    output logic [Banks-1:0][DataBits-1:0] issue_data_o,

    // Read-modify-write: row read in the previous cycle
    output logic [Banks-1:0]               rmw_valid_o,
    output logic [Banks-1:0][DataBits-1:0] rmw_data_o,
    input  logic [Banks-1:0][DataBits-1:0] rmw_wdata_i,

    output logic [CountBits-1:0] count_o,

    // Reset sweep of the array, one row of every bank per cycle
    output logic               sweep_o,
    output logic [RowBits-1:0] sweep_row_o
);

  localparam int unsigned Depth = Cfg.UpdQueueDepth;
  localparam int unsigned MaxWait = Cfg.UpdMaxWait;
  localparam int unsigned WaitBits = $clog2(MaxWait + 1);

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

  // Entry storage
  logic [Depth-1:0] valid_q;
  entry_state_e [Depth-1:0] state_q;
  logic [Depth-1:0][WaitBits-1:0] wait_q;
  logic [Depth-1:0][BankBits-1:0] bank_q;
  logic [Depth-1:0][RowBits-1:0] row_q;
  logic [Depth-1:0][DataBits-1:0] data_q;

  logic [Depth-1:0] valid_d;
  entry_state_e [Depth-1:0] state_d;
  logic [Depth-1:0][WaitBits-1:0] wait_d;

  logic [Depth-1:0] picked;
  logic [Depth-1:0] remove;
  logic [Depth-1:0] fill_slot;

  // The same, for either value of the kill
  logic [1:0][Depth-1:0] picked_kill;
  logic [1:0][Depth-1:0] remove_kill;
  logic [1:0][Depth-1:0] open_kill;
  logic [1:0][Depth-1:0] fill_kill;
  logic [1:0][Depth-1:0] push_slot_kill;
  logic [1:0] push_accept_kill;

  logic pred_read;

  assign pred_read = pred_valid_i && !pred_kill_i;

  // Age matrix. One flop per pair of slots says whether the lower slot holds the older entry, and
  // older[slot][other] is set when the entry in other is older than the one in slot. The pairs of a
  // free slot are left stale, because a push rewrites every pair of its slot and every reader masks
  // with valid_q.
  logic [Depth-1:0][Depth-1:0] older;

  for (genvar first = 0; first < Depth; first++) begin : g_age
    for (genvar second = first + 1; second < Depth; second++) begin : g_pair
      logic first_older_q;
      logic [1:0] first_older_kill;

      always_comb begin
        for (int unsigned kill = 0; kill < 2; kill++) begin
          first_older_kill[kill] = first_older_q;
          if (push_slot_kill[kill][second]) first_older_kill[kill] = 1'b1;
          else if (push_slot_kill[kill][first]) first_older_kill[kill] = 1'b0;
        end
      end

      // Late kill last, because the back-end redirect arrives late
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) first_older_q <= 1'b0;
        else first_older_q <= pred_kill_i ? first_older_kill[1] : first_older_kill[0];
      end

      assign older[second][first] = first_older_q;
      assign older[first][second] = !first_older_q;
    end
    assign older[first][first] = 1'b0;
  end

  // Eligibility
  logic [Depth-1:0] older_same_row;
  logic [Depth-1:0] ready;
  logic [Depth-1:0] aged;
  logic [Depth-1:0] reading;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      older_same_row[slot] = 1'b0;
      for (int unsigned other = 0; other < Depth; other++) begin
        if (valid_q[other] && older[slot][other] && bank_q[other] == bank_q[slot] &&
            row_q[other] == row_q[slot]) begin
          older_same_row[slot] = 1'b1;
        end
      end
      reading[slot] = valid_q[slot] && state_q[slot] == StateReading;
      // Plain writes of one row share a bank and leave it oldest first without the row check
      ready[slot] = valid_q[slot] && state_q[slot] != StateReading && !(Rmw && older_same_row[slot]);
      aged[slot] = ready[slot] && wait_q[slot] == WaitBits'(MaxWait);
    end
  end

  assign aged_o = aged != '0;

  // Per-bank select: the ready entry with no older ready entry on its bank. Waits grow with age,
  // so an aged entry is always the oldest ready one of its bank. An aged entry on the bank that the
  // prediction reads stays aged and goes in the next cycle. The candidates come from flops, and
  // the prediction's bank only gates them, because it arrives late from the index hash.
  logic [Banks-1:0][Depth-1:0] bank_aged;
  logic [Banks-1:0][Depth-1:0] bank_ready;
  logic [Banks-1:0][Depth-1:0] cand;
  logic [Banks-1:0] pred_banks;
  logic [Banks-1:0] pred_reads;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      pred_banks[bank] = pred_valid_i && pred_bank_i == BankBits'(bank);
      pred_reads[bank] = pred_banks[bank] && !pred_kill_i;
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        bank_aged[bank][slot]  = aged[slot] && bank_q[slot] == BankBits'(bank);
        bank_ready[bank][slot] = ready[slot] && bank_q[slot] == BankBits'(bank);
      end
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        cand[bank][slot] = bank_ready[bank][slot] && (bank_ready[bank] & older[slot]) == '0;
      end
    end
  end

  // Array ports
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      issue_valid_kill_o[0][bank] = cand[bank] != '0 && !pred_banks[bank];
      issue_valid_kill_o[1][bank] = cand[bank] != '0;
      // Late kill last, because the back-end redirect arrives late
      issue_valid_o[bank] = pred_kill_i ? issue_valid_kill_o[1][bank] : issue_valid_kill_o[0][bank];
      issue_write_o[bank] = !Rmw;
      issue_row_o[bank]   = '0;
      issue_data_o[bank]  = '0;
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (cand[bank][slot]) begin
          issue_write_o[bank] = !Rmw || state_q[slot] == StateWrite;
          issue_row_o[bank]   = row_q[slot];
          issue_data_o[bank]  = data_q[slot];
        end
      end
    end
  end

  // Row read in the previous cycle, at most one per bank
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      rmw_valid_o[bank] = 1'b0;
      rmw_data_o[bank]  = '0;
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        if (reading[slot] && bank_q[slot] == BankBits'(bank)) begin
          rmw_valid_o[bank] = 1'b1;
          rmw_data_o[bank]  = data_q[slot];
        end
      end
    end
  end

  // Picks of this cycle, with a live read and with a killed one. Each slot compares the
  // prediction's bank with its own, so the late hash gates one bit per slot and nothing moves
  // between slots.
  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      picked_kill[1][slot] = 1'b0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (cand[bank][slot]) picked_kill[1][slot] = 1'b1;
      end
      picked_kill[0][slot] = picked_kill[1][slot] && !(pred_valid_i && pred_bank_i == bank_q[slot]);
      for (int unsigned kill = 0; kill < 2; kill++) begin
        remove_kill[kill][slot] = picked_kill[kill][slot] && (!Rmw || state_q[slot] == StateWrite);
      end
    end
  end

  // Push into the lowest free slot, or into a slot that retires in this cycle
  for (genvar kill = 0; kill < 2; kill++) begin : g_kill
    assign open_kill[kill] = ~valid_q | remove_kill[kill];
    assign push_accept_kill[kill] = push_valid_i && !sweep_q && open_kill[kill] != '0;
    assign fill_kill[kill] = open_kill[kill] & ~(open_kill[kill] - 1'b1);
    assign push_slot_kill[kill] = push_accept_kill[kill] ? fill_kill[kill] : '0;
    assign push_drop_kill_o[kill] = push_valid_i && !push_accept_kill[kill];
  end

  // Next state for either value of the kill. The wait runs on through the read, so a
  // read-modify-write that was aged at its read is aged again at its write.
  logic [1:0][Depth-1:0] valid_kill;
  entry_state_e [1:0][Depth-1:0] state_kill;
  logic [1:0][Depth-1:0][WaitBits-1:0] wait_kill;

  always_comb begin
    for (int unsigned kill = 0; kill < 2; kill++) begin
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        valid_kill[kill][slot] = valid_q[slot] && !remove_kill[kill][slot];
        state_kill[kill][slot] = state_q[slot];
        wait_kill[kill][slot]  = wait_q[slot];
        if (picked_kill[kill][slot] && !remove_kill[kill][slot]) begin
          state_kill[kill][slot] = StateReading;
        end else if (reading[slot]) begin
          state_kill[kill][slot] = StateWrite;
        end
        if (valid_q[slot] && wait_q[slot] != WaitBits'(MaxWait)) begin
          wait_kill[kill][slot] = wait_q[slot] + 1'b1;
        end
        if (push_slot_kill[kill][slot]) begin
          valid_kill[kill][slot] = 1'b1;
          state_kill[kill][slot] = Rmw ? StateRead : StateWrite;
          wait_kill[kill][slot]  = '0;
        end
      end
    end
  end

  // The back-end redirect arrives late, so its kill only picks between the two results
  assign picked      = pred_kill_i ? picked_kill[1] : picked_kill[0];
  assign remove      = pred_kill_i ? remove_kill[1] : remove_kill[0];
  assign fill_slot   = pred_kill_i ? fill_kill[1] : fill_kill[0];
  assign push_drop_o = pred_kill_i ? push_drop_kill_o[1] : push_drop_kill_o[0];
  assign valid_d     = pred_kill_i ? valid_kill[1] : valid_kill[0];
  assign state_d     = pred_kill_i ? state_kill[1] : state_kill[0];
  assign wait_d      = pred_kill_i ? wait_kill[1] : wait_kill[0];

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

  // Payload flops. The lowest open slot takes the incoming payload even without an accepted push.
  // That slot holds no entry in the next cycle unless the push is accepted, and the payload
  // enables then do not wait for the push's valid or the sweep.
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      if (fill_slot[slot]) begin
        bank_q[slot] <= push_bank_i;
        row_q[slot]  <= push_row_i;
        data_q[slot] <= push_data_i;
      end else if (reading[slot]) begin
        data_q[slot] <= rmw_wdata_i[bank_q[slot]];
      end
    end
  end

  // Assertions, each of one expression so that the proof reads them too
  logic pred_q;
  logic pred_prev_q;
  logic [Banks-1:0] read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_q <= 1'b0;
      pred_prev_q <= 1'b0;
      read_q <= '0;
    end else begin
      pred_q <= pred_read;
      pred_prev_q <= pred_q;
      read_q <= issue_valid_o & ~issue_write_o;
    end
  end

  logic [Depth-1:0] age_cycle;
  logic [Depth-1:0] wait_over;
  logic [Banks-1:0][Depth-1:0] bank_slots;
  logic [Banks-1:0] pick_bad;
  logic [Banks-1:0] port_bad;
  logic pick_order_bad;
  logic [Banks-1:0] reading_many;
  logic [Banks-1:0] idle_with_work;
  logic [Banks-1:0] aged_skipped;
  logic [Depth-1:0] wait_order_bad;

  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      wait_over[slot] = valid_q[slot] && wait_q[slot] > WaitBits'(MaxWait);
      wait_order_bad[slot] = 1'b0;
      age_cycle[slot] = 1'b0;
      for (int unsigned other = 0; other < Depth; other++) begin
        if (valid_q[slot] && valid_q[other] && older[slot][other] &&
            wait_q[slot] > wait_q[other]) begin
          wait_order_bad[slot] = 1'b1;
        end
        // Transitive over live entries
        for (int unsigned third = 0; third < Depth; third++) begin
          if (valid_q[slot] && valid_q[other] && valid_q[third] && older[slot][other] &&
              older[other][third] && !older[slot][third] && slot != third) begin
            age_cycle[slot] = 1'b1;
          end
        end
      end
    end
    pick_order_bad = (picked & older_same_row) != '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        bank_slots[bank][slot] = bank_q[slot] == BankBits'(bank);
      end
      pick_bad[bank] = !$onehot0(picked & bank_slots[bank]) ||
          (picked & bank_slots[bank] & ~bank_ready[bank]) != '0;
      port_bad[bank] = issue_valid_o[bank] != ((picked & cand[bank]) != '0);
      reading_many[bank] = 1'b0;
      for (int unsigned slot = 0; slot < Depth; slot++) begin
        for (int unsigned other = 0; other < slot; other++) begin
          if (reading[slot] && reading[other] && bank_q[slot] == BankBits'(bank) &&
              bank_q[other] == BankBits'(bank)) begin
            reading_many[bank] = 1'b1;
          end
        end
      end
      idle_with_work[bank] = bank_ready[bank] != '0 && !pred_reads[bank] && !issue_valid_o[bank];
      aged_skipped[bank]   = bank_aged[bank] != '0 && !pred_reads[bank] &&
          (picked & bank_aged[bank]) == '0;
    end
  end

  a_age_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_cycle == '0)
  else $error("update queue age matrix is not an order of its entries: %b", valid_q);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= CountBits'(Depth))
  else $error("update queue count %0d over depth", count_o);

  a_drop_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !push_drop_o || sweep_q || ((count_o == CountBits'(Depth)) && remove == '0))
  else $error("update dropped with a free queue slot outside the sweep");

  a_one_access_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_bad == '0)
  else $error("update queue picked an ineligible slot or two slots for one bank");

  // The array ports decode the prediction's bank on their own, and must issue exactly the slots
  // that the selected next state takes
  a_ports_follow_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_bad == '0)
  else $error("array port issue differs from the slots the queue takes: %b", picked);

  a_same_row_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pick_order_bad)
  else $error("update issued ahead of an older update of the same row");

  // The owner holds S0 while an entry is aged, except in the two cycles after a redirect, which
  // makes no prediction read. So an aged entry yields its bank at most twice in a row.
  a_pred_meets_aged_after_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pred_read && aged_o && pred_q && pred_prev_q))
  else $error("prediction read made while an update is aged, after two cycles with a read");

  a_pred_bank_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pred_read || !issue_valid_o[pred_bank_i])
  else $error("update issued on the prediction's bank");

  a_aged_issues :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aged_skipped == '0)
  else $error("aged update passed over on its bank");

  a_wait_by_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_order_bad == '0)
  else $error("update waited longer than an older one");

  a_free_bank_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_with_work == '0)
  else $error("bank left idle with a ready update");

  a_one_reading_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reading_many == '0)
  else $error("more than one row read in flight on one bank");

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_check
    a_read_then_capture :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !read_q[bank] || rmw_valid_o[bank])
    else $error("row read without a capture in the next cycle");
  end

  a_sweep_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sweep_q || issue_valid_o == '0)
  else $error("update issued during the reset sweep");

  if (!Rmw) begin : g_plain_check
    a_plain_writes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rmw_valid_o == '0 && (issue_write_o | ~issue_valid_o) == '1)
    else $error("read-modify-write state in a plain-write queue");
  end

  a_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_over == '0)
  else $error("update wait counter past its limit");

`ifndef FORMAL
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {valid_q, push_valid_i, pred_valid_i, pred_kill_i, issue_valid_o, rmw_valid_o, push_drop_o}
  ))
  else $error("unknown valid in update queue");
`endif

endmodule
