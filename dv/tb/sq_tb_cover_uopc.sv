// Follows micro-op cache lookups, the packets it hits, its evictions and fence.i, for the corner
// case of fence.i over cached code and for the redirect penalty of micro-op cache hits
module sq_tb_cover_uopc
  import sq_pkg::*;
  import sq_tb_pkg::*;
  import sq_tb_cover_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    localparam int unsigned SetBits = $clog2(
        Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.IcacheLineBytes)
    )
) (
    input logic clk_i,
    input logic rst_ni,
    input logic hit_taken_i,
    input logic miss_taken_i,
    input sq_fetch_block_t lookup_block_i,
    input sq_ppn_t lookup_ppn_i,
    input logic fence_i_i,
    input logic evict_valid_i,
    input logic [SetBits-1:0] evict_set_i
);

  localparam int unsigned LineBits = $clog2(Cfg.IcacheLineBytes);

  u64_t lookup_paddr;
  int unsigned lookup_set;

  initial begin
    sq_tb_cover_watch(CoverFenceIUopCache);
    sq_tb_uopc_pkg::uopc_watched = 1'b1;
    sq_tb_uopc_pkg::packet_bytes = Cfg.FetchBytes;
  end

  assign lookup_paddr = u64_t'({lookup_ppn_i, lookup_block_i.start_pc[PageBits-1:0]});
  assign lookup_set   = int'(lookup_block_i.start_pc[LineBits+:SetBits]);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_tb_uopc_pkg::clear_all();
    end else begin
      if (hit_taken_i || miss_taken_i) begin
        sq_tb_uopc_pkg::note_lookup(int'(lookup_block_i.ftq_idx), u64_t'(lookup_block_i.start_pc),
                                    hit_taken_i);
      end
      if (hit_taken_i) sq_tb_uopc_pkg::note_hit(lookup_paddr, lookup_set);
      if (evict_valid_i) sq_tb_uopc_pkg::evict(int'(evict_set_i));
      if (fence_i_i) sq_tb_uopc_pkg::fence();
    end
  end

endmodule
