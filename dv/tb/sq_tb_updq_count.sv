// Pushes and drops of one update queue, kept per instance path. Bound to sq_pred_updq, and to
// sq_bim at its update port. Pushes that the reset sweep drops are counted apart, because the
// sweep drops them by rule.
module sq_tb_updq_count (
    input logic clk_i,
    input logic rst_ni,
    input logic push_valid_i,
    input logic push_drop_o,
    input logic sweep_o
);

  string path;
  bit report_drops;

  initial begin
    path = $sformatf("%m");
    report_drops = $test$plusargs("drop_debug");
  end

  always @(posedge clk_i) begin
    if (rst_ni && (push_valid_i || push_drop_o))
      sq_tb_pred_pkg::queue_event(path, push_valid_i, push_drop_o && !sweep_o);
    if (rst_ni && push_drop_o && sweep_o) sq_tb_pred_pkg::sweep_drops++;
    if (rst_ni && push_drop_o && !sweep_o && report_drops)
      $display("SQ-TB: %0t: %s dropped an update", $time, path);
  end

endmodule
