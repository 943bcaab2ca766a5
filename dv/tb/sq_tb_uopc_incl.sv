// Inclusion of the micro-op cache in the instruction cache, checked at every micro-op cache hit.
// We keep, per physical packet, the I-cache ways that the blocks built from it were read from,
// and per set and way the line that such a build last found there. A hit is correct only while
// one of its packet's recorded ways still holds the packet's physical line, no I-cache lookup
// has missed that line since the build, and the same holds for the line before it when the
// block starts with an edge micro-op, and for the line after it when a stub line's micro-op ends
// in the next packet.
module sq_tb_uopc_incl
  import sq_pkg::*;
  import sq_tb_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    localparam int unsigned HitWidth = 2 * Cfg.DecodeWidth,
    localparam int unsigned WayBits = $clog2(Cfg.IcacheWays),
    localparam int unsigned SetBits = $clog2(
        Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.IcacheLineBytes)
    )
) (
    input logic clk_i,
    input logic rst_ni,

    input logic hit_taken_i,
    input sq_fetch_block_t lookup_block_i,
    input sq_ppn_t lookup_ppn_i,
    input logic [HitWidth-1:0] hit_lanes_i,
    input sq_uop_t [HitWidth-1:0] hit_uop_i,

    input logic blk_valid_i,
    input sq_vaddr_t blk_pc_i,
    input sq_ppn_t blk_ppn_i,
    input logic [WayBits-1:0] blk_way_i,

    input logic fence_i_i,
    input logic evict_valid_i,
    input logic [SetBits-1:0] evict_set_i,
    input logic [WayBits-1:0] evict_way_i
);

  localparam int unsigned LineBits = $clog2(Cfg.IcacheLineBytes);
  localparam u64_t PacketMask = u64_t'(Cfg.FetchBytes - 1);
  localparam u64_t PageMask = u64_t'((1 << PageBits) - 1);
  localparam int Halfwords = Cfg.FetchBytes / 2;

  typedef struct {
    bit [Cfg.IcacheWays-1:0] ways;
    time stamp;
  } build_t;

  typedef struct {
    bit   valid;
    u64_t line;
  } way_t;

  // Inputs of the cycle, evaluated at the falling edge after the instruction-cache monitor
  typedef struct {
    bit valid;
    time stamp;
    logic hit_taken;
    sq_fetch_block_t lookup_block;
    sq_ppn_t lookup_ppn;
    logic edge_hit;
    logic stub_hit;
    logic blk_valid;
    sq_vaddr_t blk_pc;
    sq_ppn_t blk_ppn;
    logic [WayBits-1:0] blk_way;
    logic fence_i;
    logic evict_valid;
    logic [SetBits-1:0] evict_set;
    logic [WayBits-1:0] evict_way;
  } sample_t;

  build_t builds[u64_t];
  way_t ways[u64_t];
  sample_t sample;
  longint unsigned hits_checked;

  function automatic int unsigned set_of(u64_t vaddr);
    return int'((vaddr >> LineBits) & ((1 << SetBits) - 1));
  endfunction

  function automatic u64_t way_key(int unsigned set, int unsigned way);
    return u64_t'(set) * Cfg.IcacheWays + u64_t'(way);
  endfunction

  function automatic void check_hit(sample_t s);
    u64_t vaddr = u64_t'(s.lookup_block.start_pc);
    u64_t paddr = u64_t'({s.lookup_ppn, s.lookup_block.start_pc[PageBits-1:0]});
    u64_t packet = paddr & ~PacketMask;
    u64_t line = paddr >> LineBits;
    int unsigned set = set_of(vaddr);
    bit held = 0;
    hits_checked++;
    if (!builds.exists(packet)) begin
      sq_tb_error($sformatf(
                  "micro-op cache hit at %h (physical %h) on a packet %s",
                  vaddr,
                  paddr,
                  "that no block was built from since reset or the last fence.i"
                  ));
      return;
    end
    for (int unsigned w = 0; w < Cfg.IcacheWays; w++) begin
      u64_t key = way_key(set, w);
      if (builds[packet].ways[w] && ways.exists(key) && ways[key].valid && ways[key].line == line)
        held = 1;
    end
    if (!held) begin
      sq_tb_error($sformatf(
                  "micro-op cache hit at %h (physical %h): %s %0d",
                  vaddr,
                  paddr,
                  "no I-cache way recorded for its packet holds the line, in set",
                  set
                  ));
    end
    if (sq_tb_uopc_pkg::icache_missed_after(set, paddr, builds[packet].stamp)) begin
      sq_tb_error($sformatf(
                  "micro-op cache hit at %h (physical %h) after an I-cache %s",
                  vaddr,
                  paddr,
                  "lookup missed its line"
                  ));
    end

    // The edge micro-op draws its first half from the line before, in the same page
    if (s.edge_hit && (vaddr & PageMask & ~PacketMask) != 0) begin
      u64_t half_vaddr = (vaddr & ~PacketMask) - 2;
      u64_t half_paddr = (paddr & ~PacketMask) - 2;
      if (sq_tb_uopc_pkg::icache_missed_after(
              set_of(half_vaddr), half_paddr, builds[packet].stamp
          )) begin
        sq_tb_error($sformatf(
                    "micro-op cache hit at %h with an edge micro-op after an I-cache %s",
                    vaddr,
                    "lookup missed the line of its first half"
                    ));
      end
    end

    // A stub line's micro-op draws its second half from the next packet, in the same page
    if (s.stub_hit) begin
      u64_t half_vaddr = (vaddr & ~PacketMask) + Cfg.FetchBytes;
      u64_t half_paddr = (paddr & ~PacketMask) + Cfg.FetchBytes;
      sq_tb_cover_pkg::sq_tb_cover_hit(sq_tb_cover_pkg::CoverStubHit);
      if ((half_vaddr & PageMask) == 0) begin
        sq_tb_error($sformatf("micro-op cache hit at %h with a stub micro-op across a page", vaddr));
      end else if (sq_tb_uopc_pkg::icache_missed_after(
              set_of(half_vaddr), half_paddr, builds[packet].stamp
          )) begin
        sq_tb_error($sformatf(
                    "micro-op cache hit at %h with a stub micro-op after an I-cache %s",
                    vaddr,
                    "lookup missed the line of its second half"
                    ));
      end
    end
  endfunction

  function automatic void record_build(sample_t s);
    u64_t paddr = u64_t'({s.blk_ppn, s.blk_pc[PageBits-1:0]});
    u64_t packet = paddr & ~PacketMask;
    u64_t key = way_key(set_of(u64_t'(s.blk_pc)), int'(s.blk_way));
    if (!builds.exists(packet)) builds[packet].ways = '0;
    builds[packet].ways[s.blk_way] = 1'b1;
    builds[packet].stamp = s.stamp;
    ways[key].valid = 1'b1;
    ways[key].line = paddr >> LineBits;
  endfunction

  initial begin
    hits_checked = 0;
    sq_tb_cover_pkg::sq_tb_cover_watch(sq_tb_cover_pkg::CoverStubHit);
  end

  final $display("SQ-TB: micro-op cache inclusion checked at %0d hits", hits_checked);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample.valid <= 1'b0;
    end else begin
      sample.valid <= 1'b1;
      sample.stamp <= sq_tb_uopc_pkg::now();
      sample.hit_taken <= hit_taken_i;
      sample.lookup_block <= lookup_block_i;
      sample.lookup_ppn <= lookup_ppn_i;
      sample.edge_hit <= hit_lanes_i[0] && (hit_uop_i[0].offset == -1);
      sample.stub_hit <= hit_lanes_i[0] &&
          (int'(hit_uop_i[0].offset) + int'(hit_uop_i[0].len_hw) > Halfwords);
      sample.blk_valid <= blk_valid_i;
      sample.blk_pc <= blk_pc_i;
      sample.blk_ppn <= blk_ppn_i;
      sample.blk_way <= blk_way_i;
      sample.fence_i <= fence_i_i;
      sample.evict_valid <= evict_valid_i;
      sample.evict_set <= evict_set_i;
      sample.evict_way <= evict_way_i;
    end
  end

  // A hit is checked before the evictions and fence.i of its own cycle
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      builds.delete();
      ways.delete();
    end else if (sample.valid) begin
      if (sample.hit_taken) check_hit(sample);
      if (sample.blk_valid) record_build(sample);
      if (sample.evict_valid) begin
        automatic u64_t key = way_key(int'(sample.evict_set), int'(sample.evict_way));
        if (ways.exists(key)) ways[key].valid = 1'b0;
      end
      if (sample.fence_i) begin
        builds.delete();
        ways.delete();
      end
    end
  end

endmodule
