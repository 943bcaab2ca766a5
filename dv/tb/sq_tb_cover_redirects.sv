// Counts cycles in which both redirects reach the arbiter while a refill beat is taken, and every
// pre-decode redirect. Marks every back-end redirect whose target is a 32-bit instruction in the
// last halfword of its packet, read from the testbench's memory, and counts back-end redirects in
// two and three consecutive cycles and those one or two cycles after a fence.i pulse.
module sq_tb_cover_redirects
  import sq_pkg::*;
  import sq_tb_pkg::*;
  import sq_tb_cover_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic backend_redirect_i,
    input sq_vaddr_t backend_target_i,
    input logic predecode_redirect_i,
    input logic refill_beat_i,
    input logic fence_i_i
);

  localparam u64_t PacketMask = u64_t'(Cfg.FetchBytes - 1);

  function automatic bit straddling(u64_t target);
    int unsigned first_half;
    if ((target & PacketMask) != PacketMask - 1 || memory == null || pagemap == null) return 1'b0;
    first_half = image_halfword(pagemap.to_physical(target));
    return first_half[1:0] == 2'b11;
  endfunction

  int unsigned burst;
  int unsigned since_fence;

  initial begin
    sq_tb_cover_watch(CoverRedirectsMeetRefill);
    sq_tb_cover_watch(CoverRedirectBurst2);
    sq_tb_cover_watch(CoverRedirectBurst3);
    sq_tb_cover_watch(CoverFenceIThenRedirect);
    burst = 0;
    since_fence = 3;
  end

  always @(negedge clk_i) cover_edge++;

  always @(posedge clk_i) begin
    if (!rst_ni) straddle_next_due.delete();
    if (rst_ni && predecode_redirect_i) predecode_redirects++;
    if (rst_ni && backend_redirect_i && predecode_redirect_i && refill_beat_i) begin
      sq_tb_cover_hit(CoverRedirectsMeetRefill);
    end
    if (rst_ni && backend_redirect_i) begin
      sq_tb_cover_backend_redirect(straddling(u64_t'(backend_target_i)));
      sq_tb_cover_backend_edge();
    end

    // Back-end redirects in consecutive cycles, and one or two cycles after a fence.i pulse
    burst = (rst_ni && backend_redirect_i) ? burst + 1 : 0;
    if (burst == 2) sq_tb_cover_hit(CoverRedirectBurst2);
    if (burst == 3) sq_tb_cover_hit(CoverRedirectBurst3);
    if (rst_ni && backend_redirect_i && since_fence inside {[1 : 2]})
      sq_tb_cover_hit(CoverFenceIThenRedirect);
    since_fence = (rst_ni && fence_i_i) ? 0 : ((since_fence < 3) ? since_fence + 1 : 3);
  end

endmodule
