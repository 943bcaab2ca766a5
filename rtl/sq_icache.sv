// Virtually indexed, physically tagged instruction cache arrays with their refill path.
// A read sends the set of the virtual address to every tag way and the packet row to the data bank
// holding it, and the lookup in the next cycle compares the tags with the physical page of the
// block. Refill beats go straight into the data macros and the tag is written with the first beat.
// A write wins its macro for the cycle, so a read that met it reports the way as unknown and is
// issued again. No beat is taken in the two cycles after a back-end redirect, when the redirect
// target and the block after it are read, so that both reads find the macros free. A demand miss
// on line L, or the first demand hit on a line that a prefetch filled, makes L+1 the prefetch
// candidate when it lies in the same page. The candidate's tags are probed in a cycle in which
// fetch leaves the tag array alone, and it takes a free MSHR only when the line is neither present
// nor requested and another MSHR stays free for demand misses.
module sq_icache
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    parameter type axi_ar_t = sq_axi_ar_t,
    parameter type axi_r_t = sq_axi_r_large_t,
    localparam int unsigned FetchBits = Cfg.FetchBytes * 8,
    localparam int unsigned LineOffsetBits = $clog2(Cfg.IcacheLineBytes),
    localparam int unsigned LineAddrBits = PaddrBits - LineOffsetBits,
    localparam int unsigned MshrIdBits = $clog2(Cfg.MshrCount),
    localparam int unsigned WayBits = $clog2(Cfg.IcacheWays),
    localparam int unsigned SetBits = $clog2(
        Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.IcacheLineBytes)
    )
) (
    input logic clk_i,
    input logic rst_ni,

    // Array read
    input logic      rd_req_i,
    input sq_vaddr_t rd_pc_i,

    // Lookup, one cycle after the read
    input  logic                          lookup_i,
    input  sq_vaddr_t                     lookup_pc_i,
    input  sq_ppn_t                       lookup_ppn_i,
    input  sq_page_size_e                 lookup_size_i,
    output logic                          hit_o,
    output logic                          unknown_o,
    output logic          [FetchBits-1:0] data_o,
    output logic          [  WayBits-1:0] hit_way_o,

    // Miss handling
    input  logic                  miss_i,
    output logic                  miss_ack_o,
    output logic [MshrIdBits-1:0] miss_id_o,

    // Set and way that a refill replaces
    output logic               evict_valid_o,
    output logic [SetBits-1:0] evict_set_o,
    output logic [WayBits-1:0] evict_way_o,
    output logic               evict_demand_o,
    output logic               evict_prefetch_o,

    // Refill end
    output logic                  done_valid_o,
    output logic [MshrIdBits-1:0] done_id_o,
    output logic                  done_error_o,

    // fence.i and the back-end redirect that ends it
    input logic fence_i_i,
    input logic backend_redirect_i,

    // Refill write hold
    input logic refill_hold_i,

    // Next-line prefetch enable
    input logic prefetch_enable_i,

    // AXI4 read master
    output logic    axi_ar_valid_o,
    output axi_ar_t axi_ar_o,
    input  logic    axi_ar_ready_i,
    input  logic    axi_r_valid_i,
    input  axi_r_t  axi_r_i,
    output logic    axi_r_ready_o
);

  localparam int unsigned Ways = Cfg.IcacheWays;
  localparam int unsigned Sets = Cfg.IcacheBytes / (Ways * Cfg.IcacheLineBytes);
  localparam int unsigned TagBits = PaddrBits - PageBits;
  localparam int unsigned FetchOffsetBits = $clog2(Cfg.FetchBytes);
  localparam int unsigned PacketsPerLine = Cfg.IcacheLineBytes / Cfg.FetchBytes;
  localparam int unsigned PacketBits = $clog2(PacketsPerLine);
  localparam int unsigned Banks = 2;
  localparam int unsigned PacketsPerBank = PacketsPerLine / Banks;
  localparam int unsigned PacketInBankBits = $clog2(PacketsPerBank);
  localparam int unsigned Rows = Sets * PacketsPerBank;
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned Beats = Cfg.IcacheLineBytes * 8 / Cfg.AxiDataBits;
  localparam int unsigned BeatBits = (Beats > 1) ? $clog2(Beats) : 1;
  localparam int unsigned LevelBits = 9;
  localparam int unsigned Filled = Cfg.MshrCount;
  localparam int unsigned FilledBits = $clog2(Filled);

  typedef enum logic [1:0] {
    NextIdle  = 2'd0,
    NextProbe = 2'd1,
    NextCheck = 2'd2,
    NextIssue = 2'd3
  } next_state_e;

  if (Cfg.AxiDataBits != FetchBits || PacketsPerLine < Banks) begin : g_geometry_check
    $error("sq_icache: one AXI beat must carry exactly one fetch packet, two or more per line");
  end
  if (Sets * Cfg.IcacheLineBytes < (1 << PageBits)) begin : g_index_check
    $error("sq_icache: a way must cover at least one page");
  end

  function automatic logic bank_of(input logic [PacketBits-1:0] packet);
    return packet[PacketBits-1];
  endfunction

  function automatic logic [RowBits-1:0] row_of(input logic [SetBits-1:0] set,
                                                input logic [PacketBits-1:0] packet);
    logic [PacketBits-1:0] in_bank;
    in_bank = packet & PacketBits'(PacketsPerBank - 1);
    return (RowBits'(set) << PacketInBankBits) | RowBits'(in_bank);
  endfunction

  // MSHRs and AXI
  logic [LineAddrBits-1:0] lookup_line;
  logic match;
  logic [MshrIdBits-1:0] match_id;
  logic mshr_free;
  logic mshr_free_two;
  logic [MshrIdBits-1:0] free_id;
  logic [Ways-1:0] reserved_ways;
  logic alloc;
  logic demand_alloc;
  logic prefetch_alloc;
  logic [LineAddrBits-1:0] alloc_line;
  logic [SetBits-1:0] alloc_set;
  logic [WayBits-1:0] victim;
  logic [LineAddrBits-1:0] next_line_q;
  logic [SetBits-1:0] next_set_q;
  logic next_requested;
  logic beat_valid;
  logic beat_write;
  logic [BeatBits-1:0] beat_index;
  logic [LineAddrBits-1:0] beat_line;
  logic [SetBits-1:0] beat_set;
  logic [WayBits-1:0] beat_way;
  logic [FetchBits-1:0] beat_data;
  logic done_install;
  logic done_prefetch;

  logic [SetBits-1:0] lookup_set;
  logic [PacketBits-1:0] lookup_packet;
  logic unused_lookup_pc;

  assign lookup_line = {lookup_ppn_i, lookup_pc_i[PageBits-1:LineOffsetBits]};
  assign lookup_set = lookup_pc_i[LineOffsetBits+:SetBits];
  assign lookup_packet = lookup_pc_i[FetchOffsetBits+:PacketBits];
  assign unused_lookup_pc = ^{lookup_pc_i[VaddrBits-1:LineOffsetBits+SetBits],
                              lookup_pc_i[FetchOffsetBits-1:0]};

  sq_icache_mshr #(
      .Cfg     (Cfg),
      .axi_ar_t(axi_ar_t),
      .axi_r_t (axi_r_t)
  ) u_mshr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_line_i   (lookup_line),
      .lookup_set_i    (lookup_set),
      .match_o         (match),
      .match_id_o      (match_id),
      .free_o          (mshr_free),
      .free_two_o      (mshr_free_two),
      .free_id_o       (free_id),
      .probe_line_i    (next_line_q),
      .probe_set_i     (next_set_q),
      .probe_match_o   (next_requested),
      .alloc_i         (alloc),
      .alloc_prefetch_i(prefetch_alloc),
      .alloc_line_i    (alloc_line),
      .alloc_set_i     (alloc_set),
      .alloc_way_i     (victim),
      .reserved_ways_o (reserved_ways),
      .merge_i         (miss_i && match),
      .discard_i       (fence_i_i),
      .hold_i          (refill_hold_i),
      .redirect_i      (backend_redirect_i),
      .beat_valid_o    (beat_valid),
      .beat_write_o    (beat_write),
      .beat_index_o    (beat_index),
      .beat_line_o     (beat_line),
      .beat_set_o      (beat_set),
      .beat_way_o      (beat_way),
      .beat_data_o     (beat_data),
      .done_valid_o    (done_valid_o),
      .done_id_o       (done_id_o),
      .done_install_o  (done_install),
      .done_error_o    (done_error_o),
      .done_prefetch_o (done_prefetch),
      .axi_ar_valid_o  (axi_ar_valid_o),
      .axi_ar_o        (axi_ar_o),
      .axi_ar_ready_i  (axi_ar_ready_i),
      .axi_r_valid_i   (axi_r_valid_i),
      .axi_r_i         (axi_r_i),
      .axi_r_ready_o   (axi_r_ready_o)
  );

  // fence.i window: no allocation until the back end redirects. A redirect in the pulse's own
  // cycle ends it too, because the back end sends no other.
  logic fence_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fence_pending_q <= 1'b0;
    else if (backend_redirect_i) fence_pending_q <= 1'b0;
    else if (fence_i_i) fence_pending_q <= 1'b1;
  end

  // Valid bits
  logic [Ways-1:0] valid_q[Sets];
  logic [Ways-1:0] lookup_valid;
  logic [Ways-1:0] alloc_valid;

  assign lookup_valid = valid_q[lookup_set];
  assign alloc_valid  = valid_q[alloc_set];

  // The allocation clear is applied after the fill set and fence.i overrides both
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Sets; s++) valid_q[s] <= '0;
    end else if (fence_i_i) begin
      for (int s = 0; s < Sets; s++) valid_q[s] <= '0;
    end else begin
      if (done_valid_o && done_install) valid_q[beat_set][beat_way] <= 1'b1;
      if (alloc) valid_q[alloc_set][victim] <= 1'b0;
    end
  end

  // Victim: an invalid free way first, else a free way from a pseudo-random start
  logic [7:0] lfsr_q;
  logic [Ways-1:0] free_ways;
  logic [Ways-1:0] invalid_ways;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lfsr_q <= 8'h5a;
    else lfsr_q <= {lfsr_q[6:0], lfsr_q[7] ^ lfsr_q[5] ^ lfsr_q[4] ^ lfsr_q[3]};
  end

  assign free_ways = ~reserved_ways;
  assign invalid_ways = free_ways & ~alloc_valid;

  always_comb begin
    logic found;
    logic [WayBits-1:0] way;
    victim = '0;
    found  = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      if (!found && invalid_ways[w]) begin
        victim = WayBits'(w);
        found  = 1'b1;
      end
    end
    for (int w = 0; w < Ways; w++) begin
      way = lfsr_q[WayBits-1:0] + WayBits'(w);
      if (!found && free_ways[way]) begin
        victim = way;
        found  = 1'b1;
      end
    end
  end

  // One allocation per cycle, a demand miss first. The line, set and victim are picked before
  // fence.i, which only cancels the allocation, so that the late pulse stays off the victim search.
  logic demand_open;
  logic prefetch_open;

  assign demand_open = miss_i && !match && mshr_free && !fence_pending_q;
  assign demand_alloc = demand_open && !fence_i_i;
  assign alloc = demand_alloc || prefetch_alloc;
  assign alloc_line = demand_open ? lookup_line : next_line_q;
  assign alloc_set = demand_open ? lookup_set : next_set_q;
  assign miss_ack_o = miss_i && (match || demand_alloc);
  assign miss_id_o = match ? match_id : free_id;

  // A prefetch allocation replaces a way too
  assign evict_valid_o = alloc;
  assign evict_set_o = alloc_set;
  assign evict_way_o = victim;

  // Eviction terms before fence.i and the hold, for users that select with those late
  assign evict_demand_o = demand_open;
  assign evict_prefetch_o = prefetch_open;

  // Array ports; a refill write takes the macro and blocks a read of it
  logic [SetBits-1:0] rd_set;
  logic [PacketBits-1:0] rd_packet;
  logic rd_bank;
  logic [PacketBits-1:0] beat_packet;
  logic [Ways-1:0] tag_write;
  logic probe_wanted;
  logic probe;
  logic [Ways-1:0][Banks-1:0] data_write;
  logic [Ways-1:0] blocked_q;
  logic [Ways-1:0][TagBits-1:0] tag_rdata;
  logic [Ways-1:0][Banks-1:0][FetchBits-1:0] data_rdata;

  logic unused_rd_pc;
  logic unused_beat_line;

  assign rd_set = rd_pc_i[LineOffsetBits+:SetBits];
  assign rd_packet = rd_pc_i[FetchOffsetBits+:PacketBits];
  assign unused_rd_pc = ^{
      rd_pc_i[VaddrBits-1:LineOffsetBits+SetBits], rd_pc_i[FetchOffsetBits-1:0]
  };
  assign unused_beat_line = ^beat_line[LineAddrBits-TagBits-1:0];
  assign rd_bank = bank_of(rd_packet);
  assign beat_packet = PacketBits'(beat_index);

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      tag_write[w] = beat_valid && beat_write && beat_index == '0 && beat_way == WayBits'(w);
      for (int b = 0; b < Banks; b++) begin
        data_write[w][b] = beat_valid && beat_write && beat_way == WayBits'(w) &&
            bank_of(beat_packet) == 1'(b);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) blocked_q <= '0;
    else if (rd_req_i) begin
      for (int w = 0; w < Ways; w++) blocked_q[w] <= tag_write[w] || data_write[w][rd_bank];
    end
  end

  for (genvar w = 0; w < Ways; w++) begin : g_way
    sq_sram_sp #(
        .Depth(Sets),
        .Width(TagBits)
    ) u_tag (
        .clk_i  (clk_i),
        .req_i  (rd_req_i || tag_write[w] || probe_wanted),
        .we_i   (tag_write[w]),
        .addr_i (tag_write[w] ? beat_set : (rd_req_i ? rd_set : next_set_q)),
        .wdata_i(beat_line[LineAddrBits-1-:TagBits]),
        .rdata_o(tag_rdata[w])
    );

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic read;
      assign read = rd_req_i && rd_bank == 1'(b);
      sq_sram_sp #(
          .Depth(Rows),
          .Width(FetchBits)
      ) u_data (
          .clk_i  (clk_i),
          .req_i  (read || data_write[w][b]),
          .we_i   (data_write[w][b]),
          .addr_i (data_write[w][b] ? row_of(beat_set, beat_packet) : row_of(rd_set, rd_packet)),
          .wdata_i(beat_data),
          .rdata_o(data_rdata[w][b])
      );
    end
  end

  // Lookup
  logic lookup_bank;
  logic [Ways-1:0] hit_ways;

  assign lookup_bank = bank_of(lookup_packet);

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      hit_ways[w] = lookup_i && lookup_valid[w] && !blocked_q[w] && tag_rdata[w] == lookup_ppn_i;
    end
  end

  assign hit_o = |hit_ways;
  assign unknown_o = lookup_i && !hit_o && |(lookup_valid & blocked_q);

  always_comb begin
    data_o = '0;
    hit_way_o = '0;
    for (int w = 0; w < Ways; w++) begin
      data_o |= hit_ways[w] ? data_rdata[w][lookup_bank] : '0;
      hit_way_o |= hit_ways[w] ? WayBits'(w) : '0;
    end
  end

  // Lines filled by a prefetch and not yet hit, by set and way
  logic [Filled-1:0] filled_valid_q;
  logic [Filled-1:0][SetBits-1:0] filled_set_q;
  logic [Filled-1:0][WayBits-1:0] filled_way_q;
  logic [FilledBits-1:0] filled_ptr_q;
  logic [Filled-1:0] filled_hit;
  logic [Filled-1:0] filled_replaced;
  logic filled_record;

  always_comb begin
    for (int e = 0; e < Filled; e++) begin
      filled_hit[e] = filled_valid_q[e] && filled_set_q[e] == lookup_set &&
          hit_ways[filled_way_q[e]];
      filled_replaced[e] = filled_valid_q[e] && alloc && filled_set_q[e] == alloc_set &&
          filled_way_q[e] == victim;
    end
  end

  assign filled_record = done_valid_o && done_install && done_prefetch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_valid_q <= '0;
      filled_ptr_q   <= '0;
    end else if (fence_i_i) begin
      filled_valid_q <= '0;
    end else begin
      filled_valid_q <= filled_valid_q & ~filled_hit & ~filled_replaced;
      if (filled_record) begin
        filled_valid_q[filled_ptr_q] <= 1'b1;
        filled_ptr_q <= filled_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (filled_record) begin
      filled_set_q[filled_ptr_q] <= beat_set;
      filled_way_q[filled_ptr_q] <= beat_way;
    end
  end

  // Prefetch trigger, only inside the page of the lookup
  logic page_last;
  logic trigger;

  always_comb begin
    unique case (lookup_size_i)
      SqPage2M: page_last = &lookup_pc_i[PageBits+LevelBits-1:LineOffsetBits];
      SqPage1G: page_last = &lookup_pc_i[PageBits+2*LevelBits-1:LineOffsetBits];
      SqPage512G: page_last = &lookup_pc_i[PageBits+3*LevelBits-1:LineOffsetBits];
      default: page_last = &lookup_pc_i[PageBits-1:LineOffsetBits];
    endcase
  end

  assign trigger = prefetch_enable_i && !fence_pending_q && !fence_i_i && !page_last &&
      ((miss_i && miss_ack_o) || filled_hit != '0);

  // Candidate: probe its tags, check, then ask for an MSHR
  next_state_e next_state_q;
  logic next_present;

  assign probe_wanted = next_state_q == NextProbe && tag_write == '0;
  assign probe = probe_wanted && !rd_req_i;

  always_comb begin
    next_present = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      if (valid_q[next_set_q][w] && tag_rdata[w] == next_line_q[LineAddrBits-1-:TagBits]) begin
        next_present = 1'b1;
      end
    end
  end

  // The victim could be the way that F1 offers to a stalled F2, so we wait while F1 holds a packet.
  // A demand allocation or a held packet in the issue cycle sends the candidate back to the probe,
  // because the line may be filled by the time the allocation port is free again.
  assign prefetch_open = next_state_q == NextIssue && prefetch_enable_i && !demand_open &&
      mshr_free_two && !next_requested && !fence_pending_q;
  assign prefetch_alloc = prefetch_open && !refill_hold_i && !fence_i_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_state_q <= NextIdle;
    end else if (fence_i_i || !prefetch_enable_i) begin
      next_state_q <= NextIdle;
    end else if (trigger) begin
      next_state_q <= NextProbe;
    end else begin
      unique case (next_state_q)
        NextProbe: if (probe) next_state_q <= NextCheck;
        NextCheck: next_state_q <= (next_present || next_requested) ? NextIdle : NextIssue;
        NextIssue: begin
          if ((demand_alloc || refill_hold_i) && !next_requested) next_state_q <= NextProbe;
          else next_state_q <= NextIdle;
        end
        default:   ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (trigger) begin
      next_line_q <= lookup_line + 1'b1;
      next_set_q  <= lookup_set + 1'b1;
    end
  end

  // Assertions
  logic read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_q <= 1'b0;
    else read_q <= rd_req_i;
  end

  a_lookup_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_i |-> read_q)
  else $error("%m: lookup without a read in the cycle before");

  a_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit_ways))
  else $error("%m: line present in two ways");

  a_alloc_only_on_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) demand_alloc |-> !match)
  else $error("%m: allocation for a line already in an MSHR");

  a_one_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(demand_alloc && prefetch_alloc))
  else $error("%m: demand miss and prefetch allocated together");

  a_probe_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe |-> !rd_req_i && tag_write == '0)
  else $error("%m: prefetch probe met a fetch read or a tag write");

  a_probe_no_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe |=> !lookup_i)
  else $error("%m: lookup in the cycle after a prefetch probe");

  a_prefetch_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prefetch_alloc |-> prefetch_enable_i && !fence_pending_q && !fence_i_i)
  else $error("%m: prefetch allocated while disabled or after fence.i");

  a_redirect_read_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      backend_redirect_i ##1 rd_req_i |=> blocked_q == '0)
  else $error("%m: refill write met the read after a back-end redirect");

  a_redirect_next_read_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      backend_redirect_i ##2 rd_req_i |=> blocked_q == '0)
  else $error("%m: refill write met the second read after a back-end redirect");

  a_redirect_ends_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) backend_redirect_i |=> !fence_pending_q)
  else $error("%m: fence.i window open after a back-end redirect");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {hit_o, unknown_o, miss_ack_o, done_valid_o}
  ))
  else $error("%m: unknown valid");

endmodule
