// Counts cycles in which an aged update holds S0. In the cycle after a redirect, and in the second
// after a back-end redirect, S0 makes its read anyway, and those cycles do not count. An aged
// update in the cycle in which the block after a straddling back-end redirect target is due counts
// apart, whether or not it holds S0, and so does one in the cycle of a back-end redirect or in
// either of the two cycles after it.
module sq_tb_cover_updq
  import sq_tb_cover_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic aged_i,
    input logic pred_valid_i
);

  initial begin
    sq_tb_cover_watch(CoverUpdateMeetsRead);
    sq_tb_cover_watch(CoverStraddleRedirectAged);
    sq_tb_cover_watch(CoverRedirectMeetsAged);
    sq_tb_cover_watch(CoverAgedAfterRedirect);
  end

  always @(posedge clk_i) begin
    if (rst_ni && aged_i && !pred_valid_i) sq_tb_cover_hit(CoverUpdateMeetsRead);
    if (rst_ni && aged_i) sq_tb_cover_aged_update();
    if (rst_ni && aged_i) sq_tb_cover_aged_edge();
  end

endmodule
