// A predictor answers no prediction until its reset sweep has run, nor a request made while it
// was disabled. Bound to sq_tage and sq_ind. The sweep must start within a few cycles of reset
// and end within Limit cycles.
module sq_tb_pred_quiet_check
  import sq_tb_pkg::*;
#(
    parameter int unsigned Limit = 1024
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic busy_o,
    input logic resp_valid_o
);

  localparam int unsigned StartCycles = 4;

  logic seen_busy_q;
  logic swept_q;
  logic enable_q;
  int unsigned cycles_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_busy_q <= 1'b0;
      swept_q <= 1'b0;
      enable_q <= 1'b0;
      cycles_q <= 0;
    end else begin
      enable_q <= enable_i;
      if (!swept_q) cycles_q <= cycles_q + 1;
      if (busy_o) seen_busy_q <= 1'b1;
      if (seen_busy_q && !busy_o && !swept_q) begin
        swept_q <= 1'b1;
        sq_tb_pred_pkg::sweeps_seen++;
      end
      if (!seen_busy_q && !busy_o && cycles_q == StartCycles)
        sq_tb_error($sformatf("%m: no reset sweep within %0d cycles of reset", StartCycles));
      if (!swept_q && cycles_q == Limit)
        sq_tb_error($sformatf("%m: reset sweep not over after %0d cycles", Limit));
      if (resp_valid_o && (busy_o || !swept_q))
        sq_tb_error($sformatf("%m: prediction answered before the reset sweep ended"));
      if (resp_valid_o && !enable_q)
        sq_tb_error($sformatf("%m: prediction answered for a request made while disabled"));
    end
  end

endmodule
