// Counts straddling instructions completed in a block whose page missed the ITLB
module sq_tb_cover_predecode
  import sq_pkg::*;
  import sq_tb_cover_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic blk_valid_i,
    input sq_ftq_idx_t blk_idx_i,
    input logic blk_pending_i,
    input sq_vaddr_t blk_start_pc_i,
    input sq_exc_e blk_exc_i
);

  logic page_straddle;

  initial begin
    sq_tb_cover_watch(CoverStraddleItlbMiss);
    sq_tb_cover_watch(CoverStraddleFault);
  end

  // Position 0 holds the first half from the previous block, so at a page base it came from the
  // page before
  assign page_straddle = blk_valid_i && blk_pending_i && (blk_start_pc_i[PageBits-1:0] == '0);

  always @(posedge clk_i) begin
    if (rst_ni && page_straddle && block_after_tlb_miss.exists(longint'(blk_idx_i)) &&
        block_after_tlb_miss[longint'(blk_idx_i)]) begin
      sq_tb_cover_hit(CoverStraddleItlbMiss);
      if (blk_exc_i != SqExcNone) sq_tb_cover_hit(CoverStraddleFault);
    end
  end

endmodule
