// Micro-op cache: lines of decoded micro-ops beside the instruction cache.
// Every way of a set is read in F0, and F1 compares the tags with the block's physical page, start
// halfword and pending state. A hit is checked against the block's prediction from the stored
// pre-decode summary and served up to the checked end, or up to the end of a shorter line for a
// back-end redirect target, in which case the rest of the block is fetched separately. Each way is
// split into two banks by the low set bit, and lines are filled from F4 whenever no lookup reads
// their bank. Evictions and fence.i clear lines by location.
// A block that holds only the first half of an edge instruction at its packet end gets a line with
// that instruction, so that a redirect to it hits. Such a hit makes the next block skip the half.
module sq_uopc
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg,
    localparam int unsigned DecodeWidth = Cfg.DecodeWidth,
    localparam int unsigned HitWidth = 2 * Cfg.DecodeWidth,
    localparam int unsigned PacketBits = $clog2(Cfg.FetchBytes),
    localparam int unsigned IcWayBits = $clog2(Cfg.IcacheWays),
    localparam int unsigned IcSetBits = $clog2(
        Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.IcacheLineBytes)
    )
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Array read in F0, or again for the block that stays in F1
    input logic      rd_req_i,
    input sq_vaddr_t rd_pc_i,

    // The same read for either value of F2 ready, with and without fence.i
    input logic                  f2_ready_i,
    input logic      [1:0]       rd_req_open_i,
    input logic      [1:0]       rd_req_fence_i,
    input sq_vaddr_t [1:0]       rd_pc_case_i,

    // Lookup in F1
    input sq_fetch_block_t lookup_block_i,
    input sq_ppn_t lookup_ppn_i,
    input logic pend_valid_i,
    input logic [VaddrBits-PacketBits-1:0] pend_base_i,
    input sq_ftq_idx_t pend_next_idx_i,
    input logic partial_ok_i,
    output logic hit_o,
    output logic hit_partial_o,
    output sq_fetch_block_t hit_rest_o,
    output logic [HitWidth-1:0] hit_lanes_o,
    output sq_uop_t [HitWidth-1:0] hit_uop_o,
    output sq_pd_summary_t hit_summary_o,
    output sq_pd_redirect_t hit_redirect_o,
    output logic hit_trail_valid_o,
    output logic [15:0] hit_trail_half_o,
    output logic hit_skip_o,

    // The last hit checked again against S2's prediction
    input sq_pred_t s2_pred_i,
    input sq_vaddr_t s2_next_pc_i,
    output logic last_valid_o,
    output sq_ftq_idx_t last_idx_o,
    output logic last_fits_o,
    output logic last_cut_o,
    output sq_pd_redirect_t last_redirect_o,
    output sq_fetch_block_t last_rest_o,

    // Outcome of the block that leaves F1, and build mode
    input  logic hit_taken_i,
    input  logic miss_taken_i,
    output logic build_o,

    // Blocks leaving F2 for the build
    input logic                           blk_valid_i,
    input sq_ftq_idx_t                    blk_idx_i,
    input sq_vaddr_t                      blk_pc_i,
    input sq_ppn_t                        blk_ppn_i,
    input logic           [IcWayBits-1:0] blk_way_i,
    input logic                           blk_pend_i,
    input logic                           blk_edge_ok_i,
    input sq_pd_summary_t                 blk_summary_i,
    input sq_hw_t                         blk_end_i,
    input logic                           blk_trail_valid_i,
    input logic           [         15:0] blk_trail_half_i,
    input logic           [          4:0] blk_count_i,

    // Rows leaving F4
    input logic                      row_valid_i,
    input logic    [DecodeWidth-1:0] row_lanes_i,
    input sq_uop_t [DecodeWidth-1:0] row_uop_i,

    // Redirect, FTQ order, fences and evictions
    input sq_redirect_t redirect_i,
    input sq_ftq_idx_t ftq_head_i,
    input logic fence_i_i,
    input logic backend_redirect_i,
    input logic evict_valid_i,
    input logic [IcSetBits-1:0] evict_set_i,
    input logic [IcWayBits-1:0] evict_way_i,
    input logic [1:0] evict_open_i,
    output logic fill_blocked_o,
    output logic fill_waiting_o,
    output logic [1:0] fill_waiting_open_o
);

  localparam int unsigned Ways = 4;
  localparam int unsigned WayBits = $clog2(Ways);
  localparam int unsigned Pairs = Ways / 2;
  localparam int unsigned Sets = Cfg.UopCacheLines / Ways;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned Banks = 2;
  localparam int unsigned BankRows = Sets / Banks;
  localparam int unsigned SetTop = PacketBits + SetBits;
  localparam int unsigned VtagBits = PageBits - SetTop;
  localparam int unsigned StartBits = PacketBits - 1;
  localparam int unsigned TagBits = PpnBits + VtagBits + StartBits + 1;
  localparam int unsigned LineOffsetBits = $clog2(Cfg.IcacheLineBytes);
  localparam int unsigned IcTop = LineOffsetBits + IcSetBits;
  localparam int unsigned IcHighBits = IcTop - SetTop;
  localparam int unsigned IcLowBits = IcSetBits - IcHighBits;
  localparam int unsigned UopBits = $bits(sq_uop_t) - FtqIdxBits;
  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;
  localparam int unsigned CountBits = $clog2(DecodeWidth + 1);
  localparam int unsigned SlotBits = PacketBits - 1;
  localparam int unsigned LinePackets = Cfg.IcacheLineBytes / Cfg.FetchBytes;

  if (VtagBits < 1 || IcHighBits < 1 || SetTop < LineOffsetBits) begin : g_geometry_check
    $error("sq_uopc: a set must lie inside one page and one cache line's set bits");
  end

  typedef logic [TagBits-1:0] tag_t;

  typedef struct packed {
    tag_t tag;
    logic second;
    logic has_second;
    sq_hw_t end_offset;
    sq_pd_summary_t summary;
    logic trail_valid;
    logic [15:0] trail_half;
    logic [DecodeWidth-1:0] lanes;
    logic [DecodeWidth-1:0][UopBits-1:0] uops;
  } line_t;

  localparam int unsigned LineBits = $bits(line_t);

  // fence.i window and the fill enable. A back-end redirect in the pulse's own cycle ends the
  // window too, because the back end sends no other.
  logic fence_pending_q;
  logic cancel_all;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fence_pending_q <= 1'b0;
    else if (backend_redirect_i) fence_pending_q <= 1'b0;
    else if (fence_i_i) fence_pending_q <= 1'b1;
  end

  assign cancel_all = fence_i_i || fence_pending_q || !enable_i;
  assign fill_blocked_o = cancel_all;

  // Fill buffer
  logic buf_valid;
  logic buf_second;
  logic buf_has_second;
  sq_vaddr_t buf_pc;
  sq_ppn_t buf_ppn;
  logic [IcWayBits-1:0] buf_way;
  logic buf_pend;
  sq_pd_summary_t buf_summary;
  sq_hw_t buf_end;
  logic buf_trail_valid;
  logic [15:0] buf_trail_half;
  logic buf_stub;
  logic [DecodeWidth-1:0] buf_lanes;
  logic [DecodeWidth-1:0][UopBits-1:0] buf_uop;
  logic buf_full;
  logic buf_evict_match;
  logic buf_written;

  // Blocks of more than two rows, or whose edge instruction starts in the previous page, are not
  // installed. An edge instruction that starts in the previous cache line is installed only when
  // no eviction came between the read of its first half and the build.
  logic blk_fits;
  logic blk_has_second;
  logic blk_edge;
  logic blk_stub;

  assign blk_has_second = blk_count_i > 5'(DecodeWidth);
  assign blk_edge = blk_pend_i && (blk_pc_i[LineOffsetBits-1:PacketBits] == '0);

  // A stub holds only the first half of an edge instruction in the last halfword of its packet. Its
  // line takes that instruction from the next block's first row. The next packet must lie in the
  // same page, and an eviction in the cycle the stub leaves F2 may already have taken the line that
  // the next block reads.
  assign blk_stub = (blk_count_i == '0) && blk_trail_valid_i && !blk_pend_i &&
      (blk_pc_i[PacketBits-1:1] == SlotBits'(Halfwords - 1)) &&
      (blk_end_i == sq_hw_t'(Halfwords - 1)) && (blk_pc_i[PageBits-1:PacketBits] != '1) &&
      !evict_valid_i;
  assign blk_fits = ((blk_count_i != '0) && (blk_count_i <= 5'(2 * DecodeWidth)) &&
      !(blk_pend_i && blk_pc_i[PageBits-1:PacketBits] == '0) && !(blk_edge && !blk_edge_ok_i)) ||
      blk_stub;

  sq_uopc_fill #(
      .Cfg(Cfg)
  ) u_fill (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .blk_valid_i      (blk_valid_i && blk_fits && !cancel_all),
      .blk_idx_i        (blk_idx_i),
      .blk_pc_i         (blk_pc_i),
      .blk_ppn_i        (blk_ppn_i),
      .blk_way_i        (blk_way_i),
      .blk_pend_i       (blk_pend_i),
      .blk_summary_i    (blk_summary_i),
      .blk_end_i        (blk_end_i),
      .blk_trail_valid_i(blk_trail_valid_i),
      .blk_trail_half_i (blk_trail_half_i),
      .blk_has_second_i (blk_has_second),
      .blk_stub_i       (blk_stub),
      .row_valid_i      (row_valid_i),
      .row_lanes_i      (row_lanes_i),
      .row_uop_i        (row_uop_i),
      .redirect_i       (redirect_i),
      .ftq_head_i       (ftq_head_i),
      .cancel_all_i     (cancel_all),
      .evict_valid_i    (evict_valid_i),
      .evict_set_i      (evict_set_i),
      .evict_way_i      (evict_way_i),
      .buf_valid_o      (buf_valid),
      .buf_second_o     (buf_second),
      .buf_has_second_o (buf_has_second),
      .buf_pc_o         (buf_pc),
      .buf_ppn_o        (buf_ppn),
      .buf_way_o        (buf_way),
      .buf_pend_o       (buf_pend),
      .buf_summary_o    (buf_summary),
      .buf_end_o        (buf_end),
      .buf_trail_valid_o(buf_trail_valid),
      .buf_trail_half_o (buf_trail_half),
      .buf_stub_o       (buf_stub),
      .buf_lanes_o      (buf_lanes),
      .buf_uop_o        (buf_uop),
      .buf_full_o       (buf_full),
      .buf_evict_match_o(buf_evict_match),
      .buf_written_i    (buf_written)
  );

  // Valid bits and the cache location of every line
  logic [Ways-1:0] valid_q[Sets];
  logic [IcHighBits-1:0] ic_high_q[Sets][Ways];
  logic [IcWayBits-1:0] ic_way_q[Sets][Ways];
  logic edge_q[Sets][Ways];
  logic stub_q[Sets][Ways];

  // Line 0 of a two-line block stays invalid until line 1 is written next to it
  logic open_valid_q;
  logic [SetBits-1:0] open_set_q;
  logic [WayBits-1:0] open_way_q;

  // Each bank serves the lookup first, then the fill buffer
  logic rd_bank;
  logic [SetBits-1:0] buf_set;
  logic buf_bank;
  logic [Ways-1:0] buf_set_valid;
  logic fill_go;
  logic fill_write;
  logic [WayBits-1:0] fill_way;
  logic [Ways-1:0] way_write;
  line_t fill_line;
  logic [7:0] lfsr_q;

  assign rd_bank = rd_pc_i[PacketBits];
  assign buf_set = buf_pc[PacketBits+:SetBits];
  assign buf_bank = buf_set[0];
  assign buf_set_valid = valid_q[buf_set];
  assign fill_go = buf_valid && !(rd_req_i && (rd_bank == buf_bank));
  assign buf_written = fill_go;

  // Line 1 goes next to its open line 0, else it is dropped
  logic fill_allowed;

  always_comb begin
    logic found;
    fill_way = '0;
    found = 1'b0;
    fill_allowed = 1'b1;
    if (buf_second) begin
      fill_way = open_way_q | WayBits'(1);
      fill_allowed = open_valid_q && (open_set_q == buf_set);
    end else if (buf_has_second) begin
      for (int p = 0; p < Pairs; p++) begin
        if (!found && buf_set_valid[2*p+:2] == 2'b00) begin
          fill_way = WayBits'(2 * p);
          found = 1'b1;
        end
      end
      if (!found) fill_way = {lfsr_q[WayBits-2:0], 1'b0};
    end else begin
      for (int w = 0; w < Ways; w++) begin
        if (!found && !buf_set_valid[w]) begin
          fill_way = WayBits'(w);
          found = 1'b1;
        end
      end
      if (!found) fill_way = lfsr_q[WayBits-1:0];
    end
    fill_write = fill_go && fill_allowed;
    for (int w = 0; w < Ways; w++) way_write[w] = fill_write && (fill_way == WayBits'(w));
  end

  always_comb begin
    fill_line = '0;
    fill_line.tag = {buf_ppn, buf_pc[PageBits-1:SetTop], buf_pc[PacketBits-1:1], buf_pend};
    fill_line.second = buf_second;
    fill_line.has_second = buf_has_second;
    fill_line.end_offset = buf_end;
    fill_line.summary = buf_summary;
    fill_line.trail_valid = buf_trail_valid && !buf_stub;
    fill_line.trail_half = buf_trail_half;
    fill_line.lanes = buf_lanes;
    fill_line.uops = buf_uop;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lfsr_q <= 8'hb4;
    else lfsr_q <= {lfsr_q[6:0], lfsr_q[7] ^ lfsr_q[5] ^ lfsr_q[4] ^ lfsr_q[3]};
  end

  // Array ports for every value of F2 ready and fence.i, where fence.i empties the fill buffer.
  // Within a case the read request selects last, because it holds the FTQ's valid, which also
  // follows the back-end redirect.
  typedef struct packed {
    logic req;
    logic we;
    logic [SetBits-2:0] addr;
  } port_t;

  logic [1:0] buf_open;
  port_t [Ways-1:0][Banks-1:0][1:0][1:0] port_case;

  always_comb begin
    for (int ready = 0; ready < 2; ready++) begin
      buf_open[ready] = buf_full && !fence_pending_q && enable_i &&
          !(evict_open_i[ready] && buf_evict_match);
    end
  end

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      for (int b = 0; b < Banks; b++) begin
        for (int ready = 0; ready < 2; ready++) begin
          for (int fence = 0; fence < 2; fence++) begin
            logic [SetBits-1:0] set;
            logic read_here;
            logic write_here;
            logic write_past;
            port_t read_port;
            port_t idle_port;
            set = rd_pc_case_i[ready][PacketBits+:SetBits];
            read_here = set[0] == 1'(b);
            write_here = (fence == 0) && buf_open[ready] && fill_allowed &&
                (fill_way == WayBits'(w)) && (buf_bank == 1'(b));
            write_past = write_here && (set[0] != buf_bank);
            read_port.req = read_here || write_past;
            read_port.we = !read_here;
            read_port.addr = read_here ? set[SetBits-1:1] : buf_set[SetBits-1:1];
            idle_port.req = write_here;
            idle_port.we = 1'b1;
            idle_port.addr = buf_set[SetBits-1:1];
            port_case[w][b][ready][fence] = (fence == 0 ? rd_req_open_i[ready] :
                rd_req_fence_i[ready]) ? read_port : idle_port;
          end
        end
      end
    end
  end

  // Arrays, two banks per way
  logic rd_bank_q;
  line_t [Ways-1:0] rd_line;
  line_t [Ways-1:0][Banks-1:0] bank_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rd_bank_q <= 1'b0;
    else if (rd_req_i) rd_bank_q <= rd_bank;
  end

  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic [Banks-1:0][LineBits-1:0] rdata;
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      port_t port;

      // F2 ready follows the back-end redirect and fence.i is late too, so they pick a port last
      assign port = port_case[w][b][f2_ready_i][fence_i_i];

      sq_sram_sp #(
          .Depth(BankRows),
          .Width(LineBits)
      ) u_line (
          .clk_i  (clk_i),
          .req_i  (port.req),
          .we_i   (port.we),
          .addr_i (port.addr),
          .wdata_i(fill_line),
          .rdata_o(rdata[b])
      );
    end
    // The bank that was not read drives unknown data
    assign rd_line[w] = line_t'(rdata[rd_bank_q]);
    assign bank_line[w] = rdata;
  end

  // Lookup results, also used by the valid bits
  logic read_q;
  logic [SetBits-1:0] lookup_set;
  logic use_pend;
  tag_t lookup_tag;
  logic [Ways-1:0] match;
  logic [Ways-1:0] first;
  logic found;
  logic [WayBits-1:0] hit_way;
  line_t line0;
  line_t line1;
  logic line_short;
  sq_hw_t serve_end;

  // Rest of a block from the halfword after its served end, with the end and target of its check
  function automatic sq_fetch_block_t rest_block(
      input sq_ftq_idx_t ftq_idx,
      input logic [VaddrBits-PacketBits-1:0] packet,
      input sq_hw_t served_end,
      input sq_pred_t pred,
      input logic taken,
      input sq_hw_t end_offset,
      input sq_vaddr_t target);
    sq_fetch_block_t rest;
    rest = '0;
    rest.ftq_idx = ftq_idx;
    rest.start_pc = {packet, SlotBits'(served_end + 1'b1), 1'b0};
    rest.next_pc = target;
    rest.pred = pred;
    rest.pred.taken = taken;
    rest.pred.end_offset = end_offset;
    return rest;
  endfunction

  // Valid bits: the fill sets, then evictions and fence.i clear. A line whose block starts with an
  // edge instruction from the previous cache line also goes with any way of that line's set, and a
  // stub line whose packet ends a cache line goes with any way of the next line's set.
  logic evict_hits[Sets][Ways];
  logic [IcSetBits-1:0] evict_next_set;
  logic [IcSetBits-1:0] evict_prev_set;

  assign evict_next_set = evict_set_i + 1'b1;
  assign evict_prev_set = evict_set_i - 1'b1;

  always_comb begin
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        logic [IcSetBits-1:0] line_set;
        line_set = {ic_high_q[s][w], IcLowBits'(s >> (LineOffsetBits - PacketBits))};
        evict_hits[s][w] = evict_valid_i &&
            (((ic_way_q[s][w] == evict_way_i) && (line_set == evict_set_i)) ||
             (edge_q[s][w] && (line_set == evict_next_set)) ||
             (stub_q[s][w] && ((s & (LinePackets - 1)) == LinePackets - 1) &&
              (line_set == evict_prev_set)));
      end
    end
  end

  // A block that misses on a line too short for it builds the longer line, which serves every
  // prediction the short one did, so the short line goes now and is not found first again
  logic short_miss;

  assign short_miss = miss_taken_i && found && line_short;

  // Two blocks with the same start can both miss before the first one's fill is written, and then
  // both are installed. The lookup uses the lowest way, and every other first line with the tag
  // goes, with its second line, so that a set never keeps two copies of a block.
  logic [Ways-1:0] dup_clear;

  always_comb begin
    dup_clear = '0;
    for (int w = 0; w < Ways; w++) begin
      if (first[w] && (WayBits'(w) != hit_way)) begin
        dup_clear[w] = 1'b1;
        if (!w[0] && rd_line[w].has_second) dup_clear[w|1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Sets; s++) valid_q[s] <= '0;
      open_valid_q <= 1'b0;
    end else begin
      for (int w = 0; w < Ways; w++) begin
        if (dup_clear[w]) valid_q[lookup_set][w] <= 1'b0;
      end
      if (short_miss) begin
        valid_q[lookup_set][hit_way] <= 1'b0;
        if (line0.has_second) valid_q[lookup_set][hit_way|WayBits'(1)] <= 1'b0;
      end
      if (fill_write) begin
        if (buf_second) begin
          valid_q[buf_set][open_way_q] <= 1'b1;
          valid_q[buf_set][fill_way]   <= 1'b1;
        end else if (buf_has_second) begin
          valid_q[buf_set][fill_way] <= 1'b0;
          valid_q[buf_set][fill_way|WayBits'(1)] <= 1'b0;
        end else begin
          valid_q[buf_set][fill_way] <= 1'b1;
        end
      end
      if (fill_go) open_valid_q <= !buf_second && buf_has_second && fill_write;

      if (fence_i_i) begin
        for (int s = 0; s < Sets; s++) valid_q[s] <= '0;
      end else begin
        for (int s = 0; s < Sets; s++) begin
          for (int w = 0; w < Ways; w++) begin
            if (evict_hits[s][w]) valid_q[s][w] <= 1'b0;
          end
        end
      end
      if (fence_i_i || evict_valid_i || !enable_i) open_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_write) begin
      ic_high_q[buf_set][fill_way] <= buf_pc[IcTop-1:SetTop];
      ic_way_q[buf_set][fill_way]  <= buf_way;
      edge_q[buf_set][fill_way]    <= buf_pend && (buf_pc[LineOffsetBits-1:PacketBits] == '0);
      stub_q[buf_set][fill_way]    <= buf_stub;
    end
    if (fill_go && !buf_second) begin
      open_set_q <= buf_set;
      open_way_q <= fill_way;
    end
  end

  // Lookup

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_q <= 1'b0;
    else read_q <= rd_req_i;
  end

  assign lookup_set = lookup_block_i.start_pc[PacketBits+:SetBits];

  // Only a line for the F1 block's bank needs that block to give up a re-read
  assign fill_waiting_o = buf_valid && (buf_bank == lookup_set[0]);
  assign fill_waiting_open_o[0] = buf_open[0] && (buf_bank == lookup_set[0]);
  assign fill_waiting_open_o[1] = buf_open[1] && (buf_bank == lookup_set[0]);

  assign use_pend = pend_valid_i &&
      (lookup_block_i.start_pc[VaddrBits-1:PacketBits] == pend_base_i) &&
      (lookup_block_i.start_pc[PacketBits-1:0] == '0) && (lookup_block_i.ftq_idx == pend_next_idx_i);
  assign lookup_tag = {
    lookup_ppn_i,
    lookup_block_i.start_pc[PageBits-1:SetTop],
    lookup_block_i.start_pc[PacketBits-1:1],
    use_pend
  };

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      logic [Banks-1:0] tag_equal;
      for (int b = 0; b < Banks; b++) tag_equal[b] = bank_line[w][b].tag == lookup_tag;
      // The bank register drives every read bit, so it picks the compared tag last
      match[w] = read_q && valid_q[lookup_set][w] && tag_equal[rd_bank_q];
    end
    for (int p = 0; p < Pairs; p++) begin
      first[2*p] = match[2*p] && !rd_line[2*p].second &&
          (!rd_line[2*p].has_second || (match[2*p+1] && rd_line[2*p+1].second));
      first[2*p+1] = match[2*p+1] && !rd_line[2*p+1].second && !rd_line[2*p+1].has_second;
    end
    found   = 1'b0;
    hit_way = '0;
    for (int w = 0; w < Ways; w++) begin
      if (!found && first[w]) begin
        hit_way = WayBits'(w);
        found   = 1'b1;
      end
    end
    line0 = rd_line[hit_way];
    line1 = rd_line[hit_way|WayBits'(1)];
  end

  // Check against the block's prediction
  sq_hw_t check_end;
  logic check_taken;
  logic check_mismatch;
  sq_vaddr_t check_target;

  sq_uopc_check #(
      .Cfg(Cfg)
  ) u_check (
      .start_pc_i(lookup_block_i.start_pc),
      .next_pc_i (lookup_block_i.next_pc),
      .pred_i    (lookup_block_i.pred),
      .summary_i (line0.summary),
      .end_o     (check_end),
      .taken_o   (check_taken),
      .mismatch_o(check_mismatch),
      .target_o  (check_target)
  );

  // A line shorter than the checked end serves only a back-end redirect target, up to its own end.
  // Any other block misses and builds the longer line.
  assign line_short = line0.end_offset < check_end;
  assign serve_end = line_short ? line0.end_offset : check_end;
  assign hit_o = enable_i && found && (!line_short || partial_ok_i);
  assign hit_partial_o = line_short;

  assign hit_rest_o = rest_block(
      lookup_block_i.ftq_idx,
      lookup_block_i.start_pc[VaddrBits-1:PacketBits],
      line0.end_offset,
      lookup_block_i.pred,
      check_taken,
      check_end,
      check_target
  );

  // Micro-ops of both lines, packed and cut at the checked end
  logic [CountBits-1:0] count0;

  always_comb begin
    count0 = '0;
    for (int lane = 0; lane < DecodeWidth; lane++) count0 = count0 + CountBits'(line0.lanes[lane]);
  end

  // A stub line's instruction ends one halfword past its packet, which the block's end allows when
  // the block runs to its packet end
  logic stub_hit;
  logic signed [OffsetBits:0] serve_last;

  assign stub_hit = found && stub_q[lookup_set][hit_way] && !check_taken &&
      (serve_end == sq_hw_t'(Halfwords - 1));
  assign serve_last = $signed((OffsetBits + 1)'(serve_end)) + (OffsetBits + 1)'(stub_hit);

  always_comb begin
    logic signed [OffsetBits:0] last;
    for (int lane = 0; lane < HitWidth; lane++) begin
      hit_lanes_o[lane] = 1'b0;
      hit_uop_o[lane]   = '0;
      if (lane < DecodeWidth) begin
        hit_uop_o[lane]   = sq_uop_t'({lookup_block_i.ftq_idx, line0.uops[lane]});
        hit_lanes_o[lane] = line0.lanes[lane];
      end
      for (int shift = 0; shift <= DecodeWidth; shift++) begin
        if (count0 == CountBits'(shift) && lane >= shift && lane - shift < DecodeWidth) begin
          hit_uop_o[lane]   = sq_uop_t'({lookup_block_i.ftq_idx, line1.uops[lane-shift]});
          hit_lanes_o[lane] = line0.has_second && line1.lanes[lane-shift];
        end
      end
      last = (OffsetBits + 1)'(hit_uop_o[lane].offset) + (OffsetBits + 1)'(hit_uop_o[lane].len_hw) -
          1'b1;
      if (last > serve_last) hit_lanes_o[lane] = 1'b0;
    end
  end

  always_comb begin
    hit_redirect_o = '0;
    hit_redirect_o.valid = check_mismatch;
    hit_redirect_o.ftq_idx = lookup_block_i.ftq_idx;
    hit_redirect_o.taken = check_taken;
    hit_redirect_o.end_offset = check_end;
    hit_redirect_o.target = check_target;
  end

  assign hit_summary_o = line0.summary;
  assign hit_trail_valid_o = line0.trail_valid && !check_taken && !line_short &&
      (check_end == sq_hw_t'(Halfwords - 1));
  assign hit_trail_half_o = line0.trail_half;
  assign hit_skip_o = stub_hit;

  // Last hit. Its S2 result comes at most one cycle after it leaves F1, and an override of it keeps
  // the block when the end checked against S2's prediction is not past the end it was served with.
  logic last_valid_q;
  sq_ftq_idx_t last_idx_q;
  sq_vaddr_t last_pc_q;
  sq_pd_summary_t last_summary_q;
  sq_hw_t last_end_q;
  sq_hw_t last_check_end;
  logic last_check_taken;
  logic last_check_mismatch;
  sq_vaddr_t last_check_target;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_valid_q <= 1'b0;
    else if (hit_taken_i) last_valid_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (hit_taken_i) begin
      last_idx_q <= lookup_block_i.ftq_idx;
      last_pc_q <= lookup_block_i.start_pc;
      last_summary_q <= line0.summary;
      last_end_q <= serve_end;
    end
  end

  sq_uopc_check #(
      .Cfg(Cfg)
  ) u_last_check (
      .start_pc_i(last_pc_q),
      .next_pc_i (s2_next_pc_i),
      .pred_i    (s2_pred_i),
      .summary_i (last_summary_q),
      .end_o     (last_check_end),
      .taken_o   (last_check_taken),
      .mismatch_o(last_check_mismatch),
      .target_o  (last_check_target)
  );

  assign last_valid_o = last_valid_q;
  assign last_idx_o   = last_idx_q;
  assign last_fits_o  = last_check_end <= last_end_q;
  assign last_cut_o   = last_check_end != last_end_q;

  always_comb begin
    last_redirect_o = '0;
    last_redirect_o.valid = last_check_mismatch;
    last_redirect_o.ftq_idx = last_idx_q;
    last_redirect_o.taken = last_check_taken;
    last_redirect_o.end_offset = last_check_end;
    last_redirect_o.target = last_check_target;
  end

  // Rest of the last hit past its served end, with the checked end and target
  assign last_rest_o = rest_block(
      last_idx_q,
      last_pc_q[VaddrBits-1:PacketBits],
      last_end_q,
      s2_pred_i,
      last_check_taken,
      last_check_end,
      last_check_target
  );

  // Build mode: after a miss only taken and redirect targets are looked up
  logic build_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) build_q <= 1'b1;
    else if (hit_taken_i) build_q <= 1'b0;
    else if (miss_taken_i) build_q <= 1'b1;
  end

  assign build_o = build_q;

  // Fields not needed here
  logic unused_fields;
  assign unused_fields = ^{
      rd_pc_i[VaddrBits-1:PacketBits+1],
      rd_pc_i[PacketBits-1:0],
      rd_pc_case_i[0][VaddrBits-1:SetTop],
      rd_pc_case_i[0][PacketBits-1:0],
      rd_pc_case_i[1][VaddrBits-1:SetTop],
      rd_pc_case_i[1][PacketBits-1:0],
      buf_pc[VaddrBits-1:IcTop],
      buf_pc[0],
      line0.tag,
      line0.second,
      line1.tag,
      line1.second,
      line1.has_second,
      line1.end_offset,
      line1.summary,
      line1.trail_valid,
      line1.trail_half
  };

  // Assertions
  a_bank_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_i && (buf_bank == rd_bank) |-> (way_write == '0))
  else $error("sq_uopc: fill write in the bank of a lookup");

  a_read_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_o |-> rd_bank_q == lookup_set[0])
  else $error("sq_uopc: lookup compares lines of the other bank");

  a_hit_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_o |-> read_q)
  else $error("sq_uopc: hit without a read");

  a_hit_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit_o |-> (hit_lanes_o & (hit_lanes_o + 1'b1)) == '0)
  else $error("sq_uopc: hit lanes are not packed");

  a_hit_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_o |-> hit_lanes_o[0])
  else $error("sq_uopc: hit without a micro-op");

  a_outcome_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hit_taken_i && miss_taken_i))
  else $error("sq_uopc: block leaves F1 both as a hit and as a miss");

  a_hit_taken_is_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_taken_i |-> hit_o)
  else $error("sq_uopc: hit taken without a hit");

  // Copies that a lookup removed are gone in the next cycle, unless a fill wrote the set
  logic [SetBits-1:0] dup_set_q;
  logic [Ways-1:0] dup_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dup_set_q   <= '0;
      dup_clear_q <= '0;
    end else begin
      dup_set_q   <= lookup_set;
      dup_clear_q <= (fill_write || fence_i_i) ? '0 : dup_clear;
    end
  end

  a_one_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_q[dup_set_q] & dup_clear_q) == '0)
  else $error("sq_uopc: a second copy of a block stays valid after its lookup");

  a_redirect_ends_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) backend_redirect_i |=> !fence_pending_q)
  else $error("sq_uopc: fence.i window open after a back-end redirect");

  // A stub line holds one 32-bit instruction at its packet's last halfword
  sq_uop_t stub_line_uop;
  logic stub_line_excluded;
  logic unused_stub_line;

  assign stub_line_uop = sq_uop_t'({FtqIdxBits'(0), buf_uop[0]});
  assign stub_line_excluded = stub_line_uop.cls inside {
      SqUopBranch, SqUopJal, SqUopJalr, SqUopFusedLi, SqUopFusedCall, SqUopException
  };
  assign unused_stub_line = ^stub_line_uop;

  a_stub_line_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_write && buf_stub |-> (buf_lanes == DecodeWidth'(1)) && !stub_line_excluded &&
      (stub_line_uop.offset == sq_offset_t'(Halfwords - 1)) && (stub_line_uop.len_hw == 3'd2))
  else $error("sq_uopc: stub line without exactly one plain 32-bit instruction");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {hit_o, build_q, open_valid_q, fill_go, fence_pending_q}
  ))
  else $error("sq_uopc: unknown control state");

endmodule
