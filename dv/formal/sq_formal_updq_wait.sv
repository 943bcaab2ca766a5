// Proof harness of the update queue's wait bound, at a queue depth given by the proof.
// One accepted update, chosen freely by the watch input, is marked in its data, and it must retire
// within the bound of its push. The full-depth harness keeps the same bound as a concurrent
// assertion for simulation.
module sq_formal_updq_wait
  import sq_pkg::*;
  import sq_formal_pkg::*;
#(
    parameter bit Rmw = 1'b1,
    parameter int unsigned Depth = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   push_valid_i,
    input logic                   push_bank_i,
    input logic [UpdqRowBits-1:0] push_row_i,
    input logic                   pred_valid_i,
    input logic                   pred_kill_i,
    input logic                   pred_bank_i,
    input logic                   watch_i,

    output logic aged_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned MaxWait = UpdqCfg.UpdMaxWait;
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned AgeBits = 5;

  // The same bound as the full-depth harness, at this depth
  localparam int unsigned Bound = updq_wait_bound(Rmw, Depth);

  typedef logic [UpdqDataBits-1:0] mark_t;
  typedef logic [AgeBits-1:0] age_t;

  // Unit at the proof depth
  logic push_drop;
  mark_t push_mark;
  logic [Banks-1:0] issue_valid;
  logic [Banks-1:0] issue_write;
  logic [Banks-1:0][UpdqRowBits-1:0] issue_row;
  mark_t [Banks-1:0] issue_data;
  logic [Banks-1:0] rmw_valid;
  mark_t [Banks-1:0] rmw_data;
  logic [CountBits-1:0] count;
  logic sweep;
  logic [UpdqRowBits-1:0] sweep_row;

  sq_formal_updq_env #(
      .Rmw  (Rmw),
      .Depth(Depth)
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

  // Marked update
  logic push_accept;
  logic pushed_q;
  logic retired_q;
  age_t age_q;
  logic mark_retire;

  assign push_accept = push_valid_i && !push_drop;
  assign push_mark   = mark_t'(watch_i && !pushed_q);

  always_comb begin
    mark_retire = 1'b0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (issue_valid[bank] && issue_write[bank] && issue_data[bank][0]) mark_retire = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= 1'b0;
      retired_q <= 1'b0;
      age_q <= '0;
    end else begin
      if (pushed_q && !retired_q && age_q != '1) age_q <= age_q + 1'b1;
      if (mark_retire) retired_q <= 1'b1;
      if (push_accept && push_mark[0]) begin
        pushed_q <= 1'b1;
        age_q <= age_t'(1);
      end
    end
  end

  // Proof property
  a_updq_wait_bound :
  assert property (@(posedge clk_i) !rst_ni || !(pushed_q && !retired_q && age_q > age_t'(Bound)));

  c_updq_wait_aged :
  cover property (@(posedge clk_i) rst_ni && pushed_q && !retired_q &&
      age_q == age_t'(MaxWait + 1));

endmodule
