// Records every instruction-cache lookup that misses, by virtual line and by set and physical line
module sq_tb_icache_watch
  import sq_pkg::*;
  import sq_tb_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic lookup_i,
    input sq_vaddr_t lookup_pc_i,
    input sq_ppn_t lookup_ppn_i,
    input logic hit_i,
    input logic unknown_i
);

  localparam int unsigned LineBits = $clog2(Cfg.IcacheLineBytes);
  localparam int unsigned SetBits = $clog2(
      Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.IcacheLineBytes)
  );

  always @(posedge clk_i) begin
    if (rst_ni && lookup_i && !hit_i && !unknown_i) begin
      sq_tb_uopc_pkg::note_icache_miss(u64_t'(lookup_pc_i), int'(lookup_pc_i[LineBits+:SetBits]),
                                       u64_t'({lookup_ppn_i, lookup_pc_i[PageBits-1:0]}));
    end
  end

endmodule
