// Counts prediction reads that lose their bank to a queued update
module sq_tb_cover_updq
  import sq_tb_cover_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic pred_valid_i,
    input logic pred_grant_i
);

  initial sq_tb_cover_watch(CoverUpdateMeetsRead);

  always @(posedge clk_i) begin
    if (rst_ni && pred_valid_i && !pred_grant_i) sq_tb_cover_hit(CoverUpdateMeetsRead);
  end

endmodule
