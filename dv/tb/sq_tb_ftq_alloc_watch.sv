// Allocation edge of every FTQ entry, and the CTRL value it was allocated under, bound to sq_ftq.
// Sampled at the falling edge, so the edge recorded is the rising edge that takes the allocation,
// and a CTRL write taken at that edge does not apply to it. It gives the reference model its timing,
// the end of reset and enables only, never an expected value.
module sq_tb_ftq_alloc_watch
  import sq_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        alloc_valid_i,
    input logic        alloc_ready_o,
    input sq_ftq_idx_t alloc_idx_o
);

  initial begin
    sq_tb_ref_time_pkg::present = 1'b1;
    sq_tb_pkg::ctrl_watched = 1'b1;
  end

  always @(negedge rst_ni) sq_tb_ref_time_pkg::clear_allocations();

  // The edge count moves in every cycle, in reset too, so that it stays in step with the clock
  always @(negedge clk_i) begin
    sq_tb_ref_time_pkg::upcoming_edge++;
    if (rst_ni && !sq_tb_ref_time_pkg::out_of_reset)
      sq_tb_ref_time_pkg::reset_ended(sq_tb_ref_time_pkg::upcoming_edge);
    if (rst_ni && alloc_valid_i && alloc_ready_o) begin
      sq_tb_ref_time_pkg::allocated_at[alloc_idx_o] = sq_tb_ref_time_pkg::upcoming_edge;
      sq_tb_ref_time_pkg::allocated[alloc_idx_o] = 1'b1;
      sq_tb_pkg::ctrl_at_allocation[alloc_idx_o] = sq_tb_pkg::ctrl_now;
    end
  end

endmodule
