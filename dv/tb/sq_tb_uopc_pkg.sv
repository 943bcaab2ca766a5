// Micro-op cache and instruction-cache events seen at unit ports, shared by the monitors, the
// inclusion checker and the back-end model
package sq_tb_uopc_pkg;
  import sq_tb_pkg::*;
  import sq_tb_cover_pkg::*;

  // Set when a monitor is bound to the micro-op cache
  bit uopc_watched;
  int unsigned packet_bytes = 32;

  // Physical packets that the micro-op cache hit since the last fence.i, with their I-cache set,
  // and those of them that a committed store wrote
  int unsigned held_set[u64_t];
  bit held_stored[u64_t];

  // Outcomes of the latest micro-op cache lookups of a block, by FTQ index and start PC. A block
  // that S2 overrides is looked up again under the same key, and the redirect penalty goes by the
  // first lookup after the redirect, so a few are kept.
  typedef struct {
    bit  hit;
    time stamp;
  } lookup_t;
  lookup_t block_lookup[u64_t][$];
  localparam int unsigned LookupsKept = 4;

  // Lookups of blocks that start at a packet base, over the last RecentWindow
  typedef struct {
    int unsigned ftq_idx;
    u64_t start_pc;
    time stamp;
  } recent_t;
  recent_t recent_lookups[$];

  // Last instruction-cache lookup miss, by virtual line and by I-cache set and physical line
  time icache_miss_vline[u64_t];
  time icache_miss_line[u64_t];

  localparam int unsigned LineShift = 6;
  localparam time ContinuationWindow = 160;
  localparam time RecentWindow = 640;

  // Every stamp comes from this scope, so that they share one time unit
  function automatic time now();
    return $time;
  endfunction

  function automatic u64_t block_key(int unsigned ftq_idx, u64_t start_pc);
    return (u64_t'(ftq_idx) << 48) | (start_pc & 64'hffff_ffff_ffff);
  endfunction

  function automatic u64_t set_line_key(int unsigned set, u64_t paddr);
    return (u64_t'(set) << 52) | (paddr >> LineShift);
  endfunction

  function automatic void clear_all();
    held_set.delete();
    held_stored.delete();
    block_lookup.delete();
    recent_lookups.delete();
    icache_miss_vline.delete();
    icache_miss_line.delete();
  endfunction

  // A later lookup of the same block within a few cycles continues it past its first line
  function automatic void note_lookup(int unsigned ftq_idx, u64_t start_pc, bit hit);
    u64_t key = block_key(ftq_idx, start_pc);
    recent_t recent;
    lookup_t lookup;
    while (recent_lookups.size() > 0 && $time - recent_lookups[0].stamp > RecentWindow) begin
      void'(recent_lookups.pop_front());
    end
    if ((start_pc & u64_t'(packet_bytes - 1)) == 0) begin
      recent.ftq_idx  = ftq_idx;
      recent.start_pc = start_pc;
      recent.stamp    = $time;
      recent_lookups.push_back(recent);
    end
    if (block_lookup.exists(key) && block_lookup[key].size() > 0 &&
        $time - block_lookup[key][$].stamp < ContinuationWindow)
      return;
    lookup.hit   = hit;
    lookup.stamp = $time;
    block_lookup[key].push_back(lookup);
    if (block_lookup[key].size() > LookupsKept) void'(block_lookup[key].pop_front());
  endfunction


  function automatic bit first_lookup_hit(int unsigned ftq_idx, u64_t start_pc, time since);
    u64_t key = block_key(ftq_idx, start_pc);
    if (!block_lookup.exists(key)) return 1'b0;
    foreach (block_lookup[key][i]) begin
      if (block_lookup[key][i].stamp >= since) return block_lookup[key][i].hit;
    end
    return 1'b0;
  endfunction

  // Outcome and time of the latest lookup of a block
  function automatic bit last_lookup(int unsigned ftq_idx, u64_t start_pc, output time stamp);
    u64_t key = block_key(ftq_idx, start_pc);
    stamp = 0;
    if (!block_lookup.exists(key) || block_lookup[key].size() == 0) return 1'b0;
    stamp = block_lookup[key][$].stamp;
    return block_lookup[key][$].hit;
  endfunction

  function automatic void note_icache_miss(u64_t vaddr, int unsigned set, u64_t paddr);
    icache_miss_vline[vaddr>>LineShift] = $time;
    icache_miss_line[set_line_key(set, paddr)] = $time;
  endfunction

  function automatic bit icache_missed_after(int unsigned set, u64_t paddr, time since);
    u64_t key = set_line_key(set, paddr);
    return icache_miss_line.exists(key) && icache_miss_line[key] > since;
  endfunction

  function automatic bit icache_missed_since(u64_t vaddr, time since);
    u64_t key = vaddr >> LineShift;
    return icache_miss_vline.exists(key) && icache_miss_vline[key] >= since;
  endfunction

  function automatic void note_hit(u64_t paddr, int unsigned set);
    held_set[paddr&~u64_t'(packet_bytes-1)] = set;
  endfunction

  // Committed store, called by the back-end model with the physical address
  function automatic void code_store(u64_t paddr);
    u64_t packet = paddr & ~u64_t'(packet_bytes - 1);
    if (held_set.exists(packet)) held_stored[packet] = 1'b1;
  endfunction

  function automatic void evict(int unsigned set);
    foreach (held_set[packet]) begin
      if (held_set[packet] == set) begin
        held_set.delete(packet);
        if (held_stored.exists(packet)) held_stored.delete(packet);
      end
    end
  endfunction

  // fence.i clears the micro-op cache, so what it held is forgotten after the count
  function automatic void fence();
    if (held_stored.size() != 0) sq_tb_cover_hit(CoverFenceIUopCache);
    held_set.delete();
    held_stored.delete();
  endfunction

endpackage
