// Counts cycles in which an aged update holds S0. In the cycle after a redirect S0 makes its read
// anyway, and that cycle does not count.
module sq_tb_cover_updq
  import sq_tb_cover_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic aged_i,
    input logic pred_valid_i
);

  initial sq_tb_cover_watch(CoverUpdateMeetsRead);

  always @(posedge clk_i) begin
    if (rst_ni && aged_i && !pred_valid_i) sq_tb_cover_hit(CoverUpdateMeetsRead);
  end

endmodule
