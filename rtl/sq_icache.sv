// Virtually indexed, physically tagged instruction cache arrays with their refill path.
// A read sends the set of the virtual address to every tag way and the packet row to the data bank
// holding it, and the lookup in the next cycle compares the tags with the physical page of the
// block. Refill beats go straight into the data macros and the tag is written with the first beat.
// A write wins its macro for the cycle, so a read that met it reports the way as unknown and is
// issued again.
module sq_icache
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    parameter type axi_ar_t = sq_axi_ar_t,
    parameter type axi_r_t = sq_axi_r_large_t,
    localparam int unsigned FetchBits = Cfg.FetchBytes * 8,
    localparam int unsigned LineOffsetBits = $clog2(Cfg.IcacheLineBytes),
    localparam int unsigned LineAddrBits = PaddrBits - LineOffsetBits,
    localparam int unsigned MshrIdBits = $clog2(Cfg.MshrCount)
) (
    input logic clk_i,
    input logic rst_ni,

    // Array read
    input logic      rd_req_i,
    input sq_vaddr_t rd_pc_i,

    // Lookup, one cycle after the read
    input  logic                      lookup_i,
    input  sq_vaddr_t                 lookup_pc_i,
    input  sq_ppn_t                   lookup_ppn_i,
    output logic                      hit_o,
    output logic                      unknown_o,
    output logic      [FetchBits-1:0] data_o,

    // Miss handling
    input  logic                  miss_i,
    output logic                  miss_ack_o,
    output logic [MshrIdBits-1:0] miss_id_o,

    // Refill end
    output logic                  done_valid_o,
    output logic [MshrIdBits-1:0] done_id_o,
    output logic                  done_error_o,

    // fence.i and the back-end redirect that ends it
    input logic fence_i_i,
    input logic backend_redirect_i,

    // Refill write hold
    input logic refill_hold_i,

    // AXI4 read master
    output logic    axi_ar_valid_o,
    output axi_ar_t axi_ar_o,
    input  logic    axi_ar_ready_i,
    input  logic    axi_r_valid_i,
    input  axi_r_t  axi_r_i,
    output logic    axi_r_ready_o
);

  localparam int unsigned Ways = Cfg.IcacheWays;
  localparam int unsigned WayBits = $clog2(Ways);
  localparam int unsigned Sets = Cfg.IcacheBytes / (Ways * Cfg.IcacheLineBytes);
  localparam int unsigned SetBits = $clog2(Sets);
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
  logic [MshrIdBits-1:0] free_id;
  logic [Ways-1:0] reserved_ways;
  logic alloc;
  logic [WayBits-1:0] victim;
  logic beat_valid;
  logic beat_write;
  logic [BeatBits-1:0] beat_index;
  logic [LineAddrBits-1:0] beat_line;
  logic [SetBits-1:0] beat_set;
  logic [WayBits-1:0] beat_way;
  logic [FetchBits-1:0] beat_data;
  logic done_install;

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
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_line_i  (lookup_line),
      .lookup_set_i   (lookup_set),
      .match_o        (match),
      .match_id_o     (match_id),
      .free_o         (mshr_free),
      .free_id_o      (free_id),
      .reserved_ways_o(reserved_ways),
      .alloc_i        (alloc),
      .alloc_way_i    (victim),
      .discard_i      (fence_i_i),
      .hold_i         (refill_hold_i),
      .beat_valid_o   (beat_valid),
      .beat_write_o   (beat_write),
      .beat_index_o   (beat_index),
      .beat_line_o    (beat_line),
      .beat_set_o     (beat_set),
      .beat_way_o     (beat_way),
      .beat_data_o    (beat_data),
      .done_valid_o   (done_valid_o),
      .done_id_o      (done_id_o),
      .done_install_o (done_install),
      .done_error_o   (done_error_o),
      .axi_ar_valid_o (axi_ar_valid_o),
      .axi_ar_o       (axi_ar_o),
      .axi_ar_ready_i (axi_ar_ready_i),
      .axi_r_valid_i  (axi_r_valid_i),
      .axi_r_i        (axi_r_i),
      .axi_r_ready_o  (axi_r_ready_o)
  );

  // fence.i window: no allocation until the back end redirects
  logic fence_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fence_pending_q <= 1'b0;
    else if (fence_i_i) fence_pending_q <= 1'b1;
    else if (backend_redirect_i) fence_pending_q <= 1'b0;
  end

  // Valid bits
  logic [Ways-1:0] valid_q[Sets];
  logic [Ways-1:0] lookup_valid;

  assign lookup_valid = valid_q[lookup_set];

  // The allocation clear is applied after the fill set and fence.i overrides both
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Sets; s++) valid_q[s] <= '0;
    end else if (fence_i_i) begin
      for (int s = 0; s < Sets; s++) valid_q[s] <= '0;
    end else begin
      if (done_valid_o && done_install) valid_q[beat_set][beat_way] <= 1'b1;
      if (alloc) valid_q[lookup_set][victim] <= 1'b0;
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
  assign invalid_ways = free_ways & ~lookup_valid;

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

  assign alloc = miss_i && !match && mshr_free && !fence_pending_q && !fence_i_i;
  assign miss_ack_o = miss_i && (match || alloc);
  assign miss_id_o = match ? match_id : free_id;

  // Array ports; a refill write takes the macro and blocks a read of it
  logic [SetBits-1:0] rd_set;
  logic [PacketBits-1:0] rd_packet;
  logic rd_bank;
  logic [PacketBits-1:0] beat_packet;
  logic [Ways-1:0] tag_write;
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
        .req_i  (rd_req_i || tag_write[w]),
        .we_i   (tag_write[w]),
        .addr_i (tag_write[w] ? beat_set : rd_set),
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
    for (int w = 0; w < Ways; w++) data_o |= hit_ways[w] ? data_rdata[w][lookup_bank] : '0;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !match)
  else $error("%m: allocation for a line already in an MSHR");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {hit_o, unknown_o, miss_ack_o, done_valid_o}
  ))
  else $error("%m: unknown valid");

endmodule
