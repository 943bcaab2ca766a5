// Marks every block that leaves F1, to F2 or as a micro-op cache hit, on a page that the ITLB has
// just missed
module sq_tb_cover_fetch
  import sq_pkg::*;
  import sq_tb_cover_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic tlb_req_fire_i,
    input sq_vpn_t tlb_req_vpn_i,
    input logic f1_leaves_i,
    input sq_fetch_block_t f1_block_i
);

  logic missed_q;
  sq_vpn_t missed_vpn_q;

  // The block waiting in F1 for its translation is the next one to leave F1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missed_q <= 1'b0;
      missed_vpn_q <= '0;
    end else if (tlb_req_fire_i) begin
      missed_q <= 1'b1;
      missed_vpn_q <= tlb_req_vpn_i;
    end else if (f1_leaves_i) begin
      missed_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && f1_leaves_i) begin
      block_after_tlb_miss[longint'(f1_block_i.ftq_idx)] =
          missed_q && (f1_block_i.start_pc[VaddrBits-1:PageBits] == missed_vpn_q);
    end
  end

endmodule
