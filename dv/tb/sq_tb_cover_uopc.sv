// Follows micro-op cache lookups, the packets it hits, its evictions and fence.i, for the corner
// case of fence.i over cached code, for a fill that waits in the fill buffer across fence.i or an
// eviction of its line, for lookups of a block that holds the first half of a fused pair, and for
// the redirect penalty of micro-op cache hits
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
    input logic [SetBits-1:0] evict_set_i,
    input logic [$clog2(Cfg.IcacheWays)-1:0] evict_way_i,
    input logic fill_waiting_i,
    input logic blk_valid_i,
    input sq_vaddr_t blk_pc_i,
    input logic [$clog2(Cfg.IcacheWays)-1:0] blk_way_i
);

  localparam int unsigned LineBits = $clog2(Cfg.IcacheLineBytes);

  // The waiting line belongs to a block that left F2 a few cycles before, so an eviction counts
  // when it names the set and way of a block recorded within this many cycles
  localparam int unsigned RecordWindow = 16;

  typedef struct {
    int unsigned set;
    int unsigned way;
    longint unsigned cycle;
  } record_t;

  record_t records[$];
  longint unsigned cycle;
  bit waited;

  u64_t lookup_paddr;
  int unsigned lookup_set;

  initial begin
    sq_tb_cover_watch(CoverFenceIUopCache);
    sq_tb_cover_watch(CoverFillWaitFenceI);
    sq_tb_cover_watch(CoverFillWaitEvict);
    sq_tb_cover_watch(CoverEdgeAfterWrongPath);
    sq_tb_cover_watch(CoverFusedEdgeLookup);
    sq_tb_uopc_pkg::uopc_watched = 1'b1;
    sq_tb_uopc_pkg::packet_bytes = Cfg.FetchBytes;
  end

  assign lookup_paddr = u64_t'({lookup_ppn_i, lookup_block_i.start_pc[PageBits-1:0]});
  assign lookup_set   = int'(lookup_block_i.start_pc[LineBits+:SetBits]);

  function automatic bit evicts_recent_record();
    foreach (records[i]) begin
      if (records[i].set == int'(evict_set_i) && records[i].way == int'(evict_way_i)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_tb_uopc_pkg::clear_all();
      records.delete();
      cycle  = 0;
      waited = 1'b0;
    end else begin
      cycle++;
      while (records.size() > 0 && cycle - records[0].cycle > RecordWindow) begin
        void'(records.pop_front());
      end
      // The buffer's waiting flag drops in the cycle of the cancel, so the line counts as
      // waiting when the flag was up in the cycle before
      if (waited && fence_i_i) sq_tb_cover_hit(CoverFillWaitFenceI);
      if (waited && evict_valid_i && evicts_recent_record()) sq_tb_cover_hit(CoverFillWaitEvict);
      waited = fill_waiting_i;
      if (blk_valid_i) begin
        record_t record;
        record.set = int'(blk_pc_i[LineBits+:SetBits]);
        record.way = int'(blk_way_i);
        record.cycle = cycle;
        records.push_back(record);
      end
      if (hit_taken_i || miss_taken_i) begin
        sq_tb_uopc_pkg::note_lookup(int'(lookup_block_i.ftq_idx), u64_t'(lookup_block_i.start_pc),
                                    hit_taken_i);
        if (sq_tb_cover_fused_edge(lookup_paddr, Cfg.FetchBytes)) begin
          sq_tb_cover_hit(CoverFusedEdgeLookup);
        end
      end
      if (hit_taken_i) sq_tb_uopc_pkg::note_hit(lookup_paddr, lookup_set);
      if (evict_valid_i) sq_tb_uopc_pkg::evict(int'(evict_set_i));
      if (fence_i_i) sq_tb_uopc_pkg::fence();
    end
  end

endmodule
