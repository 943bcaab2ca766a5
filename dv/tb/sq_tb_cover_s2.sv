// Back-end redirects that meet the BPU's own work in their cycle: a pre-decode redirect, an S2
// block that would override, and an FTQ that would accept an allocation or is full. S0 makes no
// allocation in the cycle of a back-end redirect, so the FTQ's ready alone tells the two apart.
// S2's block is followed from the S0 handshake, because any redirect squashes S0 and S1.
module sq_tb_cover_s2
  import sq_pkg::*;
  import sq_tb_cover_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         backend_redirect_i,
    input sq_ftq_idx_t  backend_idx_i,
    input logic         predecode_redirect_i,
    input sq_redirect_t redirect_i,
    input logic         alloc_valid_i,
    input logic         alloc_ready_i,
    input sq_ftq_idx_t  alloc_idx_i,
    input sq_pred_t     alloc_pred_i,
    input logic         s2_valid_i,
    input sq_ftq_idx_t  s2_idx_i,
    input sq_pred_t     s2_pred_i
);

  logic s1_valid_q, s2_valid_q;
  sq_ftq_idx_t s1_idx_q, s2_idx_q;
  sq_pred_t s1_pred_q, s2_pred_q;

  initial begin
    sq_tb_cover_watch(CoverRedirectMeetsPredecode);
    sq_tb_cover_watch(CoverRedirectMeetsOverride);
    sq_tb_cover_watch(CoverRedirectSquashesS2);
    sq_tb_cover_watch(CoverRedirectMeetsAlloc);
    sq_tb_cover_watch(CoverRedirectMeetsFtqFull);
  end

  // The fields that S2 compares with S0's prediction, short of the next PC
  function automatic sq_pred_t compared(sq_pred_t pred);
    sq_pred_t result = pred;
    result.behind_taken  = 1'b0;
    result.behind_offset = '0;
    return result;
  endfunction

  // S2's output is read also when the redirect squashes its block, so an S2 prediction that
  // differs from S0's counts as the override that the redirect drops. A difference in the next
  // PC alone is not seen, so the count is a lower bound.
  always @(posedge clk_i) begin
    if (rst_ni && backend_redirect_i) begin
      if (predecode_redirect_i) sq_tb_cover_hit(CoverRedirectMeetsPredecode);
      if (s2_valid_q && backend_idx_i != s2_idx_q) begin
        sq_tb_cover_hit(CoverRedirectSquashesS2);
        if (compared(s2_pred_i) != compared(s2_pred_q)) sq_tb_cover_hit(CoverRedirectMeetsOverride);
      end
      if (alloc_ready_i) sq_tb_cover_hit(CoverRedirectMeetsAlloc);
      else sq_tb_cover_hit(CoverRedirectMeetsFtqFull);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= alloc_valid_i && alloc_ready_i && !redirect_i.valid;
      s1_idx_q   <= alloc_idx_i;
      s1_pred_q  <= alloc_pred_i;
      s2_valid_q <= s1_valid_q && !redirect_i.valid;
      s2_idx_q   <= s1_idx_q;
      s2_pred_q  <= s1_pred_q;
    end
  end

  // The shadow must follow S2, and an S2 prediction that differs from S0's must override when no
  // other redirect comes, or the counts above mean nothing
  always @(posedge clk_i) begin
    if (rst_ni && !redirect_i.valid &&
        (s2_valid_q != s2_valid_i || (s2_valid_i && s2_idx_q != s2_idx_i)))
      sq_tb_pkg::sq_tb_error($sformatf("S2 shadow holds %0d at %0d, S2 %0d at %0d", s2_valid_q,
                                       s2_idx_q, s2_valid_i, s2_idx_i));
    if (rst_ni && s2_valid_q && !redirect_i.valid && compared(s2_pred_i) != compared(s2_pred_q))
      sq_tb_pkg::sq_tb_error($sformatf("S2 block %0d differs from its S0 prediction, no override",
                                       s2_idx_q));
  end

endmodule
