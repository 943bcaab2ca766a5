// Proof harness of the predictor update queue.
// Two accepted updates, chosen freely by the watch inputs, are marked in their data: a first one
// and a later second one. The properties check that each marked update issues on its own bank and
// row and retires exactly once, that a second update of the same row never passes the first, that
// a row read comes back as the capture of the same entry in the next cycle, that the queue's count
// matches accepted minus retired updates, and that only a full queue or the reset sweep drops an
// update. The wait bound is checked here in simulation only, and proved by the wait harness.
module sq_formal_updq
  import sq_pkg::*;
  import sq_formal_pkg::*;
#(
    parameter bit Rmw = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   push_valid_i,
    input logic                   push_bank_i,
    input logic [UpdqRowBits-1:0] push_row_i,
    input logic                   pred_valid_i,
    input logic                   pred_kill_i,
    input logic                   pred_bank_i,
    input logic                   watch_first_i,
    input logic                   watch_second_i,

    output logic aged_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned Rows = 1 << UpdqRowBits;
  localparam int unsigned Depth = UpdqCfg.UpdQueueDepth;
  localparam int unsigned SweepBits = UpdqRowBits + 1;
  localparam int unsigned First = 0;
  localparam int unsigned Second = 1;

  localparam int unsigned Bound = updq_wait_bound(Rmw, Depth);

  typedef logic [UpdqDataBits-1:0] mark_t;

  // Unit at the proof size
  logic push_drop;
  mark_t push_mark;
  logic [Banks-1:0] issue_valid;
  logic [Banks-1:0] issue_write;
  logic [Banks-1:0][UpdqRowBits-1:0] issue_row;
  mark_t [Banks-1:0] issue_data;
  logic [Banks-1:0] rmw_valid;
  mark_t [Banks-1:0] rmw_data;
  logic [2:0] count;
  logic sweep;
  logic [UpdqRowBits-1:0] sweep_row;

  sq_formal_updq_env #(
      .Rmw(Rmw)
  ) u_env (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid_i),
      .push_bank_i  (push_bank_i),
      .push_row_i   (push_row_i),
      .push_data_i  (push_mark),
      .push_drop_o  (push_drop),
      .pred_valid_i (pred_valid_i),
      .pred_kill_i  (pred_kill_i),
      .pred_bank_i  (pred_bank_i),
      .aged_o       (aged_o),
      .issue_valid_o(issue_valid),
      .issue_write_o(issue_write),
      .issue_row_o  (issue_row),
      .issue_data_o (issue_data),
      .rmw_valid_o  (rmw_valid),
      .rmw_data_o   (rmw_data),
      .count_o      (count),
      .sweep_o      (sweep),
      .sweep_row_o  (sweep_row)
  );

  // Marked updates. A marked push that is dropped marks nothing, so a later one may take the mark.
  logic push_accept;
  logic [1:0] pushed_q;
  logic [1:0] retired_q;
  logic [1:0] bank_q;
  logic [1:0][UpdqRowBits-1:0] row_q;
  logic [1:0] mark_retire;
  logic [1:0] mark_issue;
  logic [1:0] mark_issue_bad;
  logic [2:0] owed_q;
  logic [1:0] retire_count;
  logic [SweepBits-1:0] since_reset_q;

  assign push_accept = push_valid_i && !push_drop;

  always_comb begin
    push_mark = '0;
    if (watch_first_i && !pushed_q[First]) push_mark[First] = 1'b1;
    else if (watch_second_i && pushed_q[First] && !pushed_q[Second]) push_mark[Second] = 1'b1;
  end

  always_comb begin
    mark_retire = '0;
    mark_issue = '0;
    mark_issue_bad = '0;
    retire_count = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      retire_count = retire_count + 2'(issue_valid[bank] && issue_write[bank]);
      for (int unsigned mark = 0; mark < 2; mark++) begin
        if (issue_valid[bank] && issue_data[bank][mark]) begin
          mark_issue[mark] = 1'b1;
          if (issue_write[bank]) mark_retire[mark] = 1'b1;
          if (bank_q[mark] != bank[0] || row_q[mark] != issue_row[bank])
            mark_issue_bad[mark] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      retired_q <= '0;
      owed_q <= '0;
      since_reset_q <= '0;
    end else begin
      if (since_reset_q != '1) since_reset_q <= since_reset_q + 1'b1;
      owed_q <= owed_q + 3'(push_accept) - 3'(retire_count);
      for (int unsigned mark = 0; mark < 2; mark++) begin
        if (mark_retire[mark]) retired_q[mark] <= 1'b1;
        if (push_accept && push_mark[mark]) begin
          pushed_q[mark] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned mark = 0; mark < 2; mark++) begin
      if (push_accept && push_mark[mark]) begin
        bank_q[mark] <= push_bank_i;
        row_q[mark]  <= push_row_i;
      end
    end
  end

  // Row reads of the previous cycle, whose capture must come back on the same bank
  logic  [Banks-1:0] read_q;
  mark_t [Banks-1:0] read_mark_q;
  logic  [Banks-1:0] capture_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_q <= '0;
    else read_q <= issue_valid & ~issue_write;
  end

  always_ff @(posedge clk_i) begin
    read_mark_q <= issue_data;
  end

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      capture_bad[bank] = rmw_valid[bank] != read_q[bank] ||
          (read_q[bank] && rmw_data[bank] != read_mark_q[bank]);
    end
  end

  logic same_row;
  assign same_row = bank_q[First] == bank_q[Second] && row_q[First] == row_q[Second];

  // Proof properties
  a_updq_issue_own_row :
  assert property (@(posedge clk_i) !rst_ni || mark_issue_bad == '0);

  a_updq_issue_live :
  assert property (@(posedge clk_i) !rst_ni || (mark_issue & ~(pushed_q & ~retired_q)) == '0);

  a_updq_row_order :
  assert property (@(posedge clk_i) !rst_ni || !(same_row && pushed_q[Second] &&
      mark_issue[Second] && !retired_q[First]));

  a_updq_count :
  assert property (@(posedge clk_i) !rst_ni || owed_q == count);

  a_updq_drop_only_full :
  assert property (@(posedge clk_i) !rst_ni || !push_drop ||
      push_valid_i && (sweep || count == 3'(Depth)));

  a_updq_free_accepts :
  assert property (@(posedge clk_i) !rst_ni || !push_valid_i || sweep ||
      count == 3'(Depth) || !push_drop);

  a_updq_pred_bank_free :
  assert property (@(posedge clk_i) !rst_ni || !pred_valid_i || !issue_valid[pred_bank_i]);

  a_updq_sweep :
  assert property (@(posedge clk_i) !rst_ni ||
      sweep == (since_reset_q < SweepBits'(Rows)) &&
      (!sweep || SweepBits'(sweep_row) == since_reset_q) && (!sweep || issue_valid == '0));

  a_updq_capture :
  assert property (@(posedge clk_i) !rst_ni || capture_bad == '0);

  c_updq_full_drop :
  cover property (@(posedge clk_i) rst_ni && push_drop && !sweep);

  c_updq_order_seen :
  cover property (@(posedge clk_i) rst_ni && same_row && mark_retire[Second]);

  // Concurrent forms for simulation
`ifndef FORMAL
  for (genvar mark = 0; mark < 2; mark++) begin : g_mark_check
    s_updq_retires_in_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        push_accept && push_mark[mark] |-> ##[1:Bound] mark_retire[mark]);

    s_updq_retires_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mark_issue[mark] |-> pushed_q[mark] && !retired_q[mark]);

    s_updq_issue_own_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mark_issue[mark] |-> !mark_issue_bad[mark]);
  end

  s_updq_row_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      same_row && pushed_q[Second] && mark_issue[Second] |-> retired_q[First]);

  s_updq_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == $past(
      count
  ) + 3'($past(
      push_accept
  )) - 3'($past(
      retire_count
  )));

  s_updq_drop_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_drop |-> push_valid_i && (sweep || count == 3'(Depth)));

  s_updq_free_accepts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i && !sweep && count < 3'(Depth) |-> !push_drop);

  s_updq_pred_bank_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pred_valid_i |-> !issue_valid[pred_bank_i]);

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_check
    s_updq_capture :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_valid[bank] && !issue_write[bank] |=>
        rmw_valid[bank] && rmw_data[bank] == $past(
        issue_data[bank]
    ));

    s_updq_capture_after_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rmw_valid[bank] |-> $past(
        issue_valid[bank] && !issue_write[bank]
    ));
  end

  s_updq_sweep_ends :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> sweep [* Rows] ##1 !sweep);
`endif

endmodule
