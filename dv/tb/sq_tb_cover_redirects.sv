// Counts cycles in which both redirects reach the arbiter while a refill beat is taken, and every
// pre-decode redirect
module sq_tb_cover_redirects
  import sq_tb_cover_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic backend_redirect_i,
    input logic predecode_redirect_i,
    input logic refill_beat_i
);

  initial sq_tb_cover_watch(CoverRedirectsMeetRefill);

  always @(posedge clk_i) begin
    if (rst_ni && predecode_redirect_i) predecode_redirects++;
    if (rst_ni && backend_redirect_i && predecode_redirect_i && refill_beat_i) begin
      sq_tb_cover_hit(CoverRedirectsMeetRefill);
    end
  end

endmodule
