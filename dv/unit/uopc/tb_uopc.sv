// Directed testbench of the micro-op cache: fill, hit rule, delivery limit, inclusion and fence.i
module tb;
  import sq_pkg::*;

  parameter bit Small = 1'b0;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int unsigned Width = Cfg.DecodeWidth;
  localparam int unsigned HitWidth = 2 * Width;
  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;
  localparam int unsigned PacketBits = $clog2(Cfg.FetchBytes);
  localparam int unsigned BaseBits = VaddrBits - PacketBits;
  localparam int unsigned IcWayBits = $clog2(Cfg.IcacheWays);
  localparam int unsigned IcSetBits = $clog2(
      Cfg.IcacheBytes / (Cfg.IcacheWays * Cfg.IcacheLineBytes)
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable;
  logic rd_req;
  sq_vaddr_t rd_pc;
  sq_fetch_block_t lookup_block;
  sq_ppn_t lookup_ppn;
  logic pend_valid;
  logic [BaseBits-1:0] pend_base;
  sq_ftq_idx_t pend_next_idx;
  logic hit;
  logic [HitWidth-1:0] hit_lanes;
  sq_uop_t [HitWidth-1:0] hit_uop;
  sq_pd_summary_t hit_summary;
  sq_pd_redirect_t hit_redirect;
  logic hit_trail_valid;
  logic [15:0] hit_trail_half;
  logic hit_skip;
  logic blk_valid;
  sq_ftq_idx_t blk_idx;
  sq_vaddr_t blk_pc;
  sq_ppn_t blk_ppn;
  logic [IcWayBits-1:0] blk_way;
  logic blk_pend;
  logic blk_edge_ok;
  sq_pd_summary_t blk_summary;
  sq_hw_t blk_end;
  logic blk_trail_valid;
  logic [15:0] blk_trail_half;
  logic [4:0] blk_count;
  logic row_valid;
  logic [Width-1:0] row_lanes;
  sq_uop_t [Width-1:0] row_uop;
  sq_redirect_t redirect;
  logic fence_i;
  logic backend_redirect;
  logic evict_valid;
  logic [IcSetBits-1:0] evict_set;
  logic [IcWayBits-1:0] evict_way;
  logic fill_blocked;
  logic fill_waiting;
  logic [1:0] fill_waiting_open;
  logic last_valid;
  sq_ftq_idx_t last_idx;
  logic last_fits;
  logic last_cut;
  sq_pd_redirect_t last_redirect;
  sq_fetch_block_t last_rest;
  logic hit_taken;
  logic miss_taken;
  logic partial_ok;
  logic hit_partial;
  sq_fetch_block_t hit_rest;
  logic build;

  // The array ports take the read of the case that F2 ready picks. It alternates every cycle, and
  // the other case asks for the opposite read of the next packet, so a wrong pick shows up.
  logic port_ready = 1'b0;
  logic [1:0] rd_req_case;
  sq_vaddr_t [1:0] rd_pc_case;

  always @(posedge clk) port_ready <= !port_ready;

  always_comb begin
    rd_req_case[port_ready] = rd_req;
    rd_req_case[!port_ready] = !rd_req;
    rd_pc_case[port_ready] = rd_pc;
    rd_pc_case[!port_ready] = rd_pc + sq_vaddr_t'(Cfg.FetchBytes);
  end

  sq_uopc #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .enable_i          (enable),
      .rd_req_i          (rd_req),
      .rd_pc_i           (rd_pc),
      .f2_ready_i        (port_ready),
      .rd_req_open_i     (rd_req_case),
      .rd_req_fence_i    (rd_req_case),
      .rd_pc_case_i      (rd_pc_case),
      .lookup_block_i    (lookup_block),
      .lookup_ppn_i      (lookup_ppn),
      .pend_valid_i      (pend_valid),
      .pend_base_i       (pend_base),
      .pend_next_idx_i   (pend_next_idx),
      .partial_ok_i      (partial_ok),
      .hit_o             (hit),
      .hit_partial_o     (hit_partial),
      .hit_rest_o        (hit_rest),
      .hit_lanes_o       (hit_lanes),
      .hit_uop_o         (hit_uop),
      .hit_summary_o     (hit_summary),
      .hit_redirect_o    (hit_redirect),
      .hit_trail_valid_o (hit_trail_valid),
      .hit_trail_half_o  (hit_trail_half),
      .hit_skip_o        (hit_skip),
      .s2_pred_i         (lookup_block.pred),
      .s2_next_pc_i      (lookup_block.next_pc),
      .last_valid_o      (last_valid),
      .last_idx_o        (last_idx),
      .last_fits_o       (last_fits),
      .last_cut_o        (last_cut),
      .last_redirect_o   (last_redirect),
      .last_rest_o       (last_rest),
      .hit_taken_i       (hit_taken),
      .miss_taken_i      (miss_taken),
      .build_o           (build),
      .blk_valid_i       (blk_valid),
      .blk_idx_i         (blk_idx),
      .blk_pc_i          (blk_pc),
      .blk_ppn_i         (blk_ppn),
      .blk_way_i         (blk_way),
      .blk_pend_i        (blk_pend),
      .blk_edge_ok_i     (blk_edge_ok),
      .blk_summary_i     (blk_summary),
      .blk_end_i         (blk_end),
      .blk_trail_valid_i (blk_trail_valid),
      .blk_trail_half_i  (blk_trail_half),
      .blk_count_i       (blk_count),
      .row_valid_i       (row_valid),
      .row_lanes_i       (row_lanes),
      .row_uop_i         (row_uop),
      .redirect_i        (redirect),
      .ftq_head_i        ('0),
      .fence_i_i         (fence_i),
      .backend_redirect_i(backend_redirect),
      .evict_valid_i     (evict_valid),
      .evict_set_i       (evict_set),
      .evict_way_i       (evict_way),
      .evict_open_i      ({2{evict_valid}}),
      .fill_blocked_o    (fill_blocked),
      .fill_waiting_o    (fill_waiting),
      .fill_waiting_open_o(fill_waiting_open)
  );

  always #5 clk = ~clk;

  int errors;
  int checks;

  task automatic fail(input string text);
    $error("%s", text);
    errors++;
  endtask

  // Stored micro-op of a block: one halfword each from the first offset, tagged by the block
  function automatic sq_uop_t make_uop(input int tag, input int number, input int first);
    sq_uop_t uop;
    uop = '0;
    uop.offset = sq_offset_t'(first + number);
    uop.len_hw = 3'd1;
    uop.cls = SqUopAlu;
    uop.insn = 32'(tag * 256 + number);
    return uop;
  endfunction

  function automatic sq_pd_summary_t no_cfi();
    return '0;
  endfunction

  function automatic sq_pd_summary_t branch_at(input int slot);
    sq_pd_summary_t summary;
    summary = '0;
    summary.cfi[0].valid = 1'b1;
    summary.cfi[0].offset = sq_hw_t'(slot);
    summary.cfi[0].kind = SqCfiBranch;
    summary.cfi[0].target_lo = '0;
    summary.cfi[0].carry = SqCarrySame;
    return summary;
  endfunction

  function automatic sq_pd_summary_t cfi_at(input int slot, input sq_cfi_e kind);
    sq_pd_summary_t summary;
    summary = branch_at(slot);
    summary.cfi[0].kind = kind;
    return summary;
  endfunction

  function automatic sq_vaddr_t packet_pc(input int packet, input int start);
    return sq_vaddr_t'(48'h0000_8000_0000 + packet * Cfg.FetchBytes + 2 * start);
  endfunction

  // A block leaves F2, then its rows leave F4 on the next cycles
  task automatic fill(input int tag, input sq_vaddr_t pc, input sq_ppn_t ppn, input int way,
                      input bit pend, input int count, input int end_offset,
                      input sq_pd_summary_t summary);
    int first;
    int sent;
    first = pend ? -1 : int'(pc[PacketBits-1:1]);
    blk_valid = 1'b1;
    blk_idx = sq_ftq_idx_t'(tag);
    blk_pc = pc;
    blk_ppn = ppn;
    blk_way = IcWayBits'(way);
    blk_pend = pend;
    blk_summary = summary;
    blk_end = sq_hw_t'(end_offset);
    blk_trail_valid = 1'b0;
    blk_trail_half = '0;
    blk_count = 5'(count);
    @(posedge clk);
    #1 blk_valid = 1'b0;
    sent = 0;
    while (sent < count) begin
      row_valid = 1'b1;
      row_lanes = '0;
      row_uop   = '0;
      for (int lane = 0; lane < Width && sent < count; lane++) begin
        row_lanes[lane] = 1'b1;
        row_uop[lane] = make_uop(tag, sent, first);
        row_uop[lane].ftq_idx = sq_ftq_idx_t'(tag);
        sent++;
      end
      @(posedge clk);
      #1 row_valid = 1'b0;
    end
    repeat (4) @(posedge clk);
    #1;
    checks++;
    if (dut.buf_valid !== 1'b0) fail($sformatf("fill of tag %0d still waits for the port", tag));
  endtask

  // A stub leaves F2 with only the first half of an edge instruction, then the next block leaves F2
  // and its first row, led by the edge micro-op, leaves F4
  task automatic fill_stub(input int tag, input sq_vaddr_t pc, input sq_ppn_t ppn, input int way,
                           input sq_uop_class_e edge_class, input int edge_len = 2);
    blk_valid = 1'b1;
    blk_idx = sq_ftq_idx_t'(tag);
    blk_pc = pc;
    blk_ppn = ppn;
    blk_way = IcWayBits'(way);
    blk_pend = 1'b0;
    blk_summary = no_cfi();
    blk_end = sq_hw_t'(Halfwords - 1);
    blk_trail_valid = 1'b1;
    blk_trail_half = 16'h0613;
    blk_count = '0;
    @(posedge clk);
    #1;
    blk_idx = sq_ftq_idx_t'(tag + 1);
    blk_pc = sq_vaddr_t'(pc + 2);
    blk_pend = 1'b1;
    blk_trail_valid = 1'b0;
    blk_count = 5'd2;
    @(posedge clk);
    #1 blk_valid = 1'b0;
    @(posedge clk);
    #1 row_valid = 1'b1;
    row_lanes = '0;
    row_uop = '0;
    for (int lane = 0; lane < 2; lane++) begin
      row_lanes[lane] = 1'b1;
      row_uop[lane] = make_uop(tag + 1, lane, -1);
      row_uop[lane].ftq_idx = sq_ftq_idx_t'(tag + 1);
    end
    row_uop[0].len_hw = 3'(edge_len);
    row_uop[0].cls = edge_class;
    @(posedge clk);
    #1 row_valid = 1'b0;
    repeat (4) @(posedge clk);
    #1;
  endtask

  // A stub hit serves the edge micro-op of the next block's first row at the stub's last halfword
  task automatic expect_stub_hit(input string what, input int tag);
    checks++;
    if (hit !== 1'b1) begin
      fail($sformatf("%s: miss, expected a hit", what));
      return;
    end
    if (hit_lanes != HitWidth'(1) || hit_uop[0].insn !== 32'((tag + 1) * 256) ||
        int'(hit_uop[0].offset) != Halfwords - 1 || hit_uop[0].len_hw != 3'd2 ||
        hit_uop[0].ftq_idx !== sq_ftq_idx_t'(tag))
      fail($sformatf(
           "%s: lanes %b, lane 0 insn %h offset %0d",
           what,
           hit_lanes,
           hit_uop[0].insn,
           int'(hit_uop[0].offset)
           ));
    if (hit_skip !== 1'b1 || hit_trail_valid !== 1'b0)
      fail($sformatf("%s: skip %b, trailing half %b", what, hit_skip, hit_trail_valid));
  endtask

  // Read in one cycle, compare in the next
  // The predicted conditional slots are the summary's branches unless told otherwise
  task automatic lookup(input sq_vaddr_t pc, input sq_ppn_t ppn, input bit pend, input int tag,
                        input int pred_end, input bit taken, input sq_vaddr_t next_pc,
                        input sq_pd_summary_t slots_from = '0);
    rd_req = 1'b1;
    rd_pc  = pc;
    @(posedge clk);
    #1 rd_req = 1'b0;
    lookup_block = '0;
    lookup_block.ftq_idx = sq_ftq_idx_t'(tag);
    lookup_block.start_pc = pc;
    lookup_block.next_pc = next_pc;
    lookup_block.pred.taken = taken;
    lookup_block.pred.end_offset = sq_hw_t'(pred_end);
    for (int slot = 0; slot < 2; slot++) begin
      lookup_block.pred.slots[slot].valid = slots_from.cfi[slot].valid;
      lookup_block.pred.slots[slot].offset = slots_from.cfi[slot].offset;
      lookup_block.pred.slots[slot].kind = slots_from.cfi[slot].kind;
    end
    lookup_ppn = ppn;
    pend_valid = pend;
    pend_base = pc[VaddrBits-1:PacketBits];
    pend_next_idx = sq_ftq_idx_t'(tag);
    #1;
  endtask

  task automatic expect_miss(input string what);
    checks++;
    if (hit !== 1'b0) fail($sformatf("%s: hit, expected a miss", what));
  endtask

  // A hit of the block filled under tag, with count micro-ops up to the delivered end
  task automatic expect_hit(input string what, input int tag, input int first, input int count,
                            input bit mismatch);
    checks++;
    if (hit !== 1'b1) begin
      fail($sformatf("%s: miss, expected a hit", what));
      return;
    end
    for (int lane = 0; lane < HitWidth; lane++) begin
      if (hit_lanes[lane] !== (lane < count))
        fail($sformatf("%s: lane %0d valid %b", what, lane, hit_lanes[lane]));
      if (lane < count && (hit_uop[lane].insn !== 32'(tag * 256 + lane) ||
                           int'(hit_uop[lane].offset) != first + lane ||
                           hit_uop[lane].ftq_idx !== sq_ftq_idx_t'(tag)))
        fail($sformatf(
             "%s: lane %0d holds insn %h offset %0d",
             what,
             lane,
             hit_uop[lane].insn,
             int'(hit_uop[lane].offset)
             ));
    end
    if (hit_redirect.valid !== mismatch)
      fail($sformatf("%s: pre-decode mismatch %b, expected %b", what, hit_redirect.valid, mismatch
           ));
  endtask

  // Bench model of the banked port. A line is in the bank of its set's low bit, a fill goes in any
  // cycle whose lookup reads the other bank or nothing, and a row finds the buffer free when it is
  // empty or written in that cycle. The model keeps the micro-ops that each filled block must
  // deliver, from the rows the bench drove.
  localparam int unsigned Sets = Cfg.UopCacheLines / 4;

  sq_uop_t model_uops[sq_vaddr_t][$];
  bit model_buf;
  sq_vaddr_t model_buf_pc;

  function automatic bit bank_of(input sq_vaddr_t pc);
    return pc[PacketBits];
  endfunction

  function automatic bit model_fill_goes(input bit read, input sq_vaddr_t read_pc);
    return model_buf && !(read && bank_of(read_pc) == bank_of(model_buf_pc));
  endfunction

  // A hit that serves exactly the micro-ops the model holds for the block at pc
  task automatic expect_model_hit(input string what, input sq_vaddr_t pc);
    int count;
    checks++;
    if (hit !== 1'b1) begin
      fail($sformatf("%s: miss, expected a hit", what));
      return;
    end
    count = model_uops[pc].size();
    for (int lane = 0; lane < HitWidth; lane++) begin
      if (hit_lanes[lane] !== (lane < count))
        fail($sformatf("%s: lane %0d valid %b", what, lane, hit_lanes[lane]));
      if (lane < count && hit_uop[lane] !== model_uops[pc][lane])
        fail($sformatf("%s: lane %0d holds insn %h offset %0d, model %h offset %0d", what, lane,
                       hit_uop[lane].insn, int'(hit_uop[lane].offset), model_uops[pc][lane].insn,
                       int'(model_uops[pc][lane].offset)));
    end
  endtask

  // Lookups of the block at read_pc in every cycle while a single-line block leaves F2 and its row
  // leaves F4. Each cycle the fill's progress is checked against the model, and every lookup after
  // the first must hit with the micro-ops of the block it read.
  task automatic fill_beside_reads(input string what, input int tag, input sq_vaddr_t pc,
                                   input int count, input sq_vaddr_t read_pc, input int read_tag,
                                   input int cycles, output int written_at);
    sq_uop_t row[$];
    bit model_go;
    written_at = -1;
    row = {};
    for (int number = 0; number < count; number++) begin
      row.push_back(make_uop(tag, number, int'(pc[PacketBits-1:1])));
      row[number].ftq_idx = sq_ftq_idx_t'(tag);
    end
    for (int cycle = 0; cycle < cycles; cycle++) begin
      rd_req = 1'b1;
      rd_pc = read_pc;
      blk_valid = cycle == 0;
      blk_idx = sq_ftq_idx_t'(tag);
      blk_pc = pc;
      blk_ppn = PpnA;
      blk_way = '0;
      blk_pend = 1'b0;
      blk_summary = no_cfi();
      blk_end = sq_hw_t'(Halfwords - 1);
      blk_trail_valid = 1'b0;
      blk_count = 5'(count);
      row_valid = cycle == 1;
      row_lanes = '0;
      row_uop = '0;
      for (int lane = 0; lane < count; lane++) begin
        row_lanes[lane] = 1'b1;
        row_uop[lane]   = row[lane];
      end
      if (cycle > 0) begin
        lookup_block = '0;
        lookup_block.ftq_idx = sq_ftq_idx_t'(read_tag);
        lookup_block.start_pc = read_pc;
        lookup_block.next_pc = read_pc + sq_vaddr_t'(Cfg.FetchBytes);
        lookup_block.pred.end_offset = sq_hw_t'(Halfwords - 1);
        lookup_ppn = PpnA;
        pend_valid = 1'b0;
      end
      #1;
      model_go = model_fill_goes(1'b1, read_pc);
      checks++;
      if (dut.fill_go !== model_go || dut.buf_valid !== model_buf)
        fail($sformatf("%s, cycle %0d: buffer %b written %b, model %b written %b", what, cycle,
                       dut.buf_valid, dut.fill_go, model_buf, model_go));
      checks++;
      if (fill_waiting !== (model_buf && bank_of(model_buf_pc) == bank_of(read_pc)))
        fail($sformatf("%s, cycle %0d: fill waiting %b", what, cycle, fill_waiting));
      checks++;
      if (!fence_i && fill_waiting_open !== {2{fill_waiting}})
        fail($sformatf("%s, cycle %0d: fill waiting cases %b", what, cycle, fill_waiting_open));
      if (cycle > 0) expect_model_hit($sformatf("%s, lookup in cycle %0d", what, cycle), read_pc);
      if (model_go) begin
        written_at = cycle;
        model_buf  = 1'b0;
      end
      if (row_valid && !model_buf) begin
        model_buf = 1'b1;
        model_buf_pc = pc;
        model_uops[pc] = row;
      end
      @(posedge clk);
      #1;
    end
    rd_req = 1'b0;
    blk_valid = 1'b0;
    row_valid = 1'b0;
  endtask

  localparam sq_ppn_t PpnA = sq_ppn_t'(44'h123);
  localparam sq_ppn_t PpnB = sq_ppn_t'(44'h456);

  initial begin
    sq_vaddr_t pc;
    sq_vaddr_t fall;
    int two;
    enable = 1'b1;
    hit_taken = 1'b0;
    miss_taken = 1'b0;
    partial_ok = 1'b0;
    rd_req = 1'b0;
    rd_pc = '0;
    lookup_block = '0;
    lookup_ppn = '0;
    pend_valid = 1'b0;
    pend_base = '0;
    pend_next_idx = '0;
    blk_valid = 1'b0;
    row_valid = 1'b0;
    row_lanes = '0;
    row_uop = '0;
    redirect = '0;
    fence_i = 1'b0;
    backend_redirect = 1'b0;
    evict_valid = 1'b0;
    evict_set = '0;
    evict_way = '0;
    blk_idx = '0;
    blk_pc = '0;
    blk_ppn = '0;
    blk_way = '0;
    blk_pend = 1'b0;
    blk_edge_ok = 1'b1;
    blk_summary = '0;
    blk_end = '0;
    blk_trail_valid = 1'b0;
    blk_trail_half = '0;
    blk_count = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    two  = Width + Width / 2;

    // Single-line block, whole packet, no control flow
    pc   = packet_pc(0, 0);
    fall = packet_pc(1, 0);
    fill(1, pc, PpnA, 0, 1'b0, Width - 1, Halfwords - 1, no_cfi());
    lookup(pc, PpnA, 1'b0, 1, Halfwords - 1, 1'b0, fall);
    expect_hit("single line", 1, 0, Width - 1, 1'b0);

    // Another physical page, another start halfword, a pending half: each misses
    lookup(pc, PpnB, 1'b0, 1, Halfwords - 1, 1'b0, fall);
    expect_miss("other page");
    lookup(packet_pc(0, 1), PpnA, 1'b0, 1, Halfwords - 1, 1'b0, fall);
    expect_miss("other start");
    lookup(pc, PpnA, 1'b1, 1, Halfwords - 1, 1'b0, fall);
    expect_miss("pending half differs");

    // Two-line block, delivered in one hit
    pc = packet_pc(2, 0);
    fill(2, pc, PpnA, 1, 1'b0, two, Halfwords - 1, no_cfi());
    lookup(pc, PpnA, 1'b0, 2, Halfwords - 1, 1'b0, packet_pc(3, 0));
    expect_hit("two lines", 2, 0, two, 1'b0);

    // Block that began with a pending half
    pc = packet_pc(5, 0);
    fill(3, pc, PpnA, 2, 1'b1, 3, Halfwords - 1, no_cfi());
    lookup(pc, PpnA, 1'b1, 3, Halfwords - 1, 1'b0, packet_pc(6, 0));
    expect_hit("pending half", 3, -1, 3, 1'b0);
    lookup(pc, PpnA, 1'b0, 3, Halfwords - 1, 1'b0, packet_pc(6, 0));
    expect_miss("pending half missing");

    // A branch at halfword 2 predicted taken: delivery stops there (micro-ops at 0, 1 and 2)
    pc = packet_pc(8, 0);
    fill(4, pc, PpnA, 3, 1'b0, Width - 1, Halfwords - 1, branch_at(2));
    lookup(pc, PpnA, 1'b0, 4, 2, 1'b1, sq_target_expand(pc, '{lo: '0, carry: SqCarrySame}),
           branch_at(2));
    expect_hit("taken branch", 4, 0, 3, 1'b0);

    // The same branch with a wrong target: delivered to the branch, with a redirect
    lookup(pc, PpnA, 1'b0, 4, 2, 1'b1, packet_pc(40, 0), branch_at(2));
    expect_hit("wrong target", 4, 0, 3, 1'b1);
    checks++;
    if (hit_redirect.target !== sq_target_expand(pc, '{lo: '0, carry: SqCarrySame}))
      fail($sformatf("wrong target: redirect to %h", hit_redirect.target));

    // Fall-through without a slot for the branch: only the history is repaired, to the same PC
    lookup(pc, PpnA, 1'b0, 4, Halfwords - 1, 1'b0, packet_pc(9, 0));
    expect_hit("branch missing from the slots", 4, 0, Width - 1, 1'b1);
    checks++;
    if (hit_redirect.target !== packet_pc(9, 0) || hit_redirect.taken !== 1'b0 ||
        hit_redirect.end_offset !== sq_hw_t'(Halfwords - 1))
      fail($sformatf("history repair: redirect to %h, taken %b, end %0d", hit_redirect.target,
                     hit_redirect.taken, hit_redirect.end_offset));
    lookup(pc, PpnA, 1'b0, 4, Halfwords - 1, 1'b0, packet_pc(9, 0), branch_at(2));
    expect_hit("branch in the slots, not taken", 4, 0, Width - 1, 1'b0);

    // A predicted end on no instruction (false hit): the end is recomputed to the packet end
    lookup(pc, PpnA, 1'b0, 4, 1, 1'b1, packet_pc(40, 0));
    expect_hit("false hit", 4, 0, Width - 1, 1'b1);

    // The same false hit with the branch behind it predicted taken: the block ends there, taken
    lookup(pc, PpnA, 1'b0, 4, 1, 1'b1, packet_pc(40, 0));
    lookup_block.pred.behind_taken = 1'b1;
    lookup_block.pred.behind_offset = sq_hw_t'(2);
    #1;
    expect_hit("false hit, branch behind it taken", 4, 0, 3, 1'b1);
    checks++;
    if (hit_redirect.taken !== 1'b1 || hit_redirect.end_offset !== sq_hw_t'(2) ||
        hit_redirect.target !== sq_target_expand(pc, '{lo: '0, carry: SqCarrySame}))
      fail($sformatf("false hit, branch behind it: redirect taken %b, end %0d, target %h",
                     hit_redirect.taken, hit_redirect.end_offset, hit_redirect.target));

    // A slot behind the end that holds no branch leaves the recomputed end at the packet end
    lookup(pc, PpnA, 1'b0, 4, 1, 1'b1, packet_pc(40, 0));
    lookup_block.pred.behind_taken = 1'b1;
    lookup_block.pred.behind_offset = sq_hw_t'(5);
    #1;
    expect_hit("false hit, nothing at the slot behind it", 4, 0, Width - 1, 1'b1);

    // The hit leaves F1 and S2 then predicts the branch not taken: the rest starts at halfword 3
    // and runs to the packet end with S2's outcome
    lookup(pc, PpnA, 1'b0, 4, 2, 1'b1, sq_target_expand(pc, '{lo: '0, carry: SqCarrySame}),
           branch_at(2));
    expect_hit("hit before S2", 4, 0, 3, 1'b0);
    hit_taken = 1'b1;
    @(posedge clk);
    #1 hit_taken = 1'b0;
    lookup_block.pred.taken = 1'b0;
    lookup_block.pred.end_offset = sq_hw_t'(Halfwords - 1);
    lookup_block.next_pc = packet_pc(9, 0);
    #1;
    checks++;
    if (last_valid !== 1'b1 || last_idx !== sq_ftq_idx_t'(4) || last_fits !== 1'b0 ||
        last_cut !== 1'b1 || last_redirect.valid !== 1'b0)
      fail($sformatf("lengthened by S2: valid %b, index %0d, fits %b, cut %b, redirect %b",
                     last_valid, last_idx, last_fits, last_cut, last_redirect.valid));
    checks++;
    if (last_rest.ftq_idx !== sq_ftq_idx_t'(4) || last_rest.start_pc !== packet_pc(8, 3) ||
        last_rest.next_pc !== packet_pc(9, 0) || last_rest.pred.taken !== 1'b0 ||
        last_rest.pred.end_offset !== sq_hw_t'(Halfwords - 1))
      fail($sformatf("rest: index %0d, start %h, next %h, taken %b, end %0d", last_rest.ftq_idx,
                     last_rest.start_pc, last_rest.next_pc, last_rest.pred.taken,
                     last_rest.pred.end_offset));

    // S2 without a slot for the branch: still the rest, with a history repair to the same PC
    lookup_block.pred.slots = '0;
    #1;
    checks++;
    if (last_fits !== 1'b0 || last_redirect.valid !== 1'b1 ||
        last_redirect.end_offset !== sq_hw_t'(Halfwords - 1) ||
        last_redirect.target !== packet_pc(9, 0) || last_rest.start_pc !== packet_pc(8, 3))
      fail($sformatf("rest with repair: fits %b, redirect %b to %h, end %0d", last_fits,
                     last_redirect.valid, last_redirect.target, last_redirect.end_offset));

    // S2 agrees with the served end: the block fits and nothing is cut
    lookup_block.pred.taken = 1'b1;
    lookup_block.pred.end_offset = sq_hw_t'(2);
    lookup_block.pred.slots[0] = '{valid: 1'b1, offset: sq_hw_t'(2), kind: SqCfiBranch};
    lookup_block.next_pc = sq_target_expand(pc, '{lo: '0, carry: SqCarrySame});
    #1;
    checks++;
    if (last_fits !== 1'b1 || last_cut !== 1'b0 || last_redirect.valid !== 1'b0)
      fail($sformatf("S2 agrees: fits %b, cut %b, redirect %b", last_fits, last_cut,
                     last_redirect.valid));

    // Return-stack action at the taken end: a call predicted as a plain jump to the right target
    // is redirected with its end, outcome and target unchanged, and so is a return predicted as an
    // indirect jump. The right kinds pass.
    pc = packet_pc(16, 0);
    fill(8, pc, PpnA, 1, 1'b0, 3, 2, cfi_at(2, SqCfiCall));
    lookup(pc, PpnA, 1'b0, 8, 2, 1'b1, sq_target_expand(pc, '{lo: '0, carry: SqCarrySame}),
           cfi_at(2, SqCfiJump));
    expect_hit("call predicted as a jump", 8, 0, 3, 1'b1);
    checks++;
    if (hit_redirect.taken !== 1'b1 || hit_redirect.end_offset !== sq_hw_t'(2) ||
        hit_redirect.target !== sq_target_expand(pc, '{lo: '0, carry: SqCarrySame}))
      fail($sformatf("call as a jump: redirect taken %b, end %0d, target %h", hit_redirect.taken,
                     hit_redirect.end_offset, hit_redirect.target));
    lookup(pc, PpnA, 1'b0, 8, 2, 1'b1, sq_target_expand(pc, '{lo: '0, carry: SqCarrySame}),
           cfi_at(2, SqCfiCall));
    expect_hit("call predicted as a call", 8, 0, 3, 1'b0);

    pc = packet_pc(18, 0);
    fill(9, pc, PpnA, 2, 1'b0, 3, 2, cfi_at(2, SqCfiRet));
    lookup(pc, PpnA, 1'b0, 9, 2, 1'b1, packet_pc(50, 0), cfi_at(2, SqCfiInd));
    expect_hit("return predicted as an indirect jump", 9, 0, 3, 1'b1);
    checks++;
    if (hit_redirect.target !== packet_pc(50, 0))
      fail($sformatf("return as an indirect jump: redirect to %h", hit_redirect.target));
    lookup(pc, PpnA, 1'b0, 9, 2, 1'b1, packet_pc(50, 0), cfi_at(2, SqCfiRet));
    expect_hit("return predicted as a return", 9, 0, 3, 1'b0);

    // The same check on the last hit against S2: a call that S2 predicts as a jump
    pc = packet_pc(16, 0);
    lookup(pc, PpnA, 1'b0, 8, 2, 1'b1, sq_target_expand(pc, '{lo: '0, carry: SqCarrySame}),
           cfi_at(2, SqCfiCall));
    expect_hit("call before S2", 8, 0, 3, 1'b0);
    hit_taken = 1'b1;
    @(posedge clk);
    #1 hit_taken = 1'b0;
    lookup_block.pred.slots[0].kind = SqCfiJump;
    #1;
    checks++;
    if (last_idx !== sq_ftq_idx_t'(8) || last_fits !== 1'b1 || last_redirect.valid !== 1'b1 ||
        last_redirect.end_offset !== sq_hw_t'(2) || last_redirect.taken !== 1'b1)
      fail($sformatf("call as a jump at S2: index %0d, fits %b, redirect %b, end %0d", last_idx,
                     last_fits, last_redirect.valid, last_redirect.end_offset));
    pc = packet_pc(8, 0);

    // A line that ends before the checked end misses
    pc = packet_pc(10, 0);
    fill(5, pc, PpnA, 0, 1'b0, 3, 2, branch_at(2));
    lookup(pc, PpnA, 1'b0, 5, Halfwords - 1, 1'b0, packet_pc(11, 0));
    expect_miss("line shorter than the block");
    lookup(pc, PpnA, 1'b0, 5, 2, 1'b1, sq_target_expand(pc, '{lo: '0, carry: SqCarrySame}),
           branch_at(2));
    expect_hit("line as long as the block", 5, 0, 3, 1'b0);

    // A back-end redirect target serves the short line to its end and leaves the rest from
    // halfword 3 with its own prediction
    partial_ok = 1'b1;
    lookup(pc, PpnA, 1'b0, 5, Halfwords - 1, 1'b0, packet_pc(11, 0), branch_at(2));
    expect_hit("redirect target on a short line", 5, 0, 3, 1'b0);
    checks++;
    if (hit_partial !== 1'b1 || hit_rest.ftq_idx !== sq_ftq_idx_t'(5) ||
        hit_rest.start_pc !== packet_pc(10, 3) || hit_rest.next_pc !== packet_pc(11, 0) ||
        hit_rest.pred.taken !== 1'b0 || hit_rest.pred.end_offset !== sq_hw_t'(Halfwords - 1))
      fail($sformatf("short line: partial %b, rest %0d from %h to %h, taken %b, end %0d",
                     hit_partial, hit_rest.ftq_idx, hit_rest.start_pc, hit_rest.next_pc,
                     hit_rest.pred.taken, hit_rest.pred.end_offset));
    partial_ok = 1'b0;

    // Any other block misses there, and the short line goes so that the longer one is built
    lookup(pc, PpnA, 1'b0, 5, Halfwords - 1, 1'b0, packet_pc(11, 0), branch_at(2));
    expect_miss("short line, not a redirect target");
    miss_taken = 1'b1;
    @(posedge clk);
    #1 miss_taken = 1'b0;
    lookup(pc, PpnA, 1'b0, 5, 2, 1'b1, sq_target_expand(pc, '{lo: '0, carry: SqCarrySame}),
           branch_at(2));
    expect_miss("short line removed by the miss");

    // Eviction of the cache line of block 1 (way 0) removes it and leaves block 2 (way 1)
    evict_valid = 1'b1;
    evict_set   = packet_pc(0, 0) [$clog2(Cfg.IcacheLineBytes)+:IcSetBits];
    evict_way   = '0;
    @(posedge clk);
    #1 evict_valid = 1'b0;
    lookup(packet_pc(0, 0), PpnA, 1'b0, 1, Halfwords - 1, 1'b0, packet_pc(1, 0));
    expect_miss("evicted");
    lookup(packet_pc(2, 0), PpnA, 1'b0, 2, Halfwords - 1, 1'b0, packet_pc(3, 0));
    expect_hit("other way kept", 2, 0, two, 1'b0);

    // An eviction while the block is between F2 and the fill cancels the fill
    pc = packet_pc(12, 0);
    blk_valid = 1'b0;
    fork
      fill(6, pc, PpnA, 2, 1'b0, 2, Halfwords - 1, no_cfi());
      begin
        @(posedge clk);
        #2 evict_valid = 1'b1;
        evict_set = pc[$clog2(Cfg.IcacheLineBytes)+:IcSetBits];
        evict_way = 2'd2;
        @(posedge clk);
        #1 evict_valid = 1'b0;
      end
    join
    lookup(pc, PpnA, 1'b0, 6, Halfwords - 1, 1'b0, packet_pc(13, 0));
    expect_miss("fill cancelled by an eviction");

    // A block at a cache line start whose edge instruction began in the line before is built,
    // and an eviction of any way of that line's set removes it
    pc = packet_pc(20, 0);
    fill(10, pc, PpnA, 3, 1'b1, 2, Halfwords - 1, no_cfi());
    lookup(pc, PpnA, 1'b1, 10, Halfwords - 1, 1'b0, packet_pc(21, 0));
    expect_hit("edge instruction from the line before", 10, -1, 2, 1'b0);
    evict_valid = 1'b1;
    evict_set = IcSetBits'(pc[$clog2(Cfg.IcacheLineBytes)+:IcSetBits] - 1'b1);
    evict_way = 2'd1;
    @(posedge clk);
    #1 evict_valid = 1'b0;
    lookup(pc, PpnA, 1'b1, 10, Halfwords - 1, 1'b0, packet_pc(21, 0));
    expect_miss("line before evicted");

    // Not built when an eviction came after its first half was read
    blk_edge_ok = 1'b0;
    fill(10, pc, PpnA, 3, 1'b1, 2, Halfwords - 1, no_cfi());
    blk_edge_ok = 1'b1;
    lookup(pc, PpnA, 1'b1, 10, Halfwords - 1, 1'b0, packet_pc(21, 0));
    expect_miss("first half read before an eviction");

    // A stub at the last packet of a cache line takes the edge micro-op of the next block, and an
    // eviction of any way of the next line's set removes it
    pc = packet_pc(43, Halfwords - 1);
    fill_stub(43, pc, PpnA, 1, SqUopAlu);
    lookup(pc, PpnA, 1'b0, 43, Halfwords - 1, 1'b0, packet_pc(44, 0));
    expect_stub_hit("stub", 43);
    checks++;
    if (dut.stub_q[pc[PacketBits+:$clog2(Cfg.UopCacheLines/4)]][dut.hit_way] !== 1'b1)
      fail("stub line not marked");
    evict_valid = 1'b1;
    evict_set = IcSetBits'(pc[$clog2(Cfg.IcacheLineBytes)+:IcSetBits] + 1'b1);
    evict_way = 2'd3;
    @(posedge clk);
    #1 evict_valid = 1'b0;
    lookup(pc, PpnA, 1'b0, 43, Halfwords - 1, 1'b0, packet_pc(44, 0));
    expect_miss("stub after an eviction in the next line's set");

    // An edge branch is left out, so the stub stays without a line
    fill_stub(43, pc, PpnA, 1, SqUopBranch);
    lookup(pc, PpnA, 1'b0, 43, Halfwords - 1, 1'b0, packet_pc(44, 0));
    expect_miss("stub whose edge instruction is a branch");

    // A fused pair at the edge, of either class, and an exception are left out as well, and the
    // next block's fill goes with the stub's record
    fill_stub(43, pc, PpnA, 1, SqUopFusedLi, 4);
    lookup(pc, PpnA, 1'b0, 43, Halfwords - 1, 1'b0, packet_pc(44, 0));
    expect_miss("stub whose edge instruction is a fused lui and addi");
    lookup(packet_pc(44, 0), PpnA, 1'b1, 44, Halfwords - 1, 1'b0, packet_pc(45, 0));
    expect_miss("block after a stub left without a line");
    fill_stub(43, pc, PpnA, 1, SqUopFusedCall, 4);
    lookup(pc, PpnA, 1'b0, 43, Halfwords - 1, 1'b0, packet_pc(44, 0));
    expect_miss("stub whose edge instruction is a fused auipc and jalr");
    fill_stub(43, pc, PpnA, 1, SqUopException);
    lookup(pc, PpnA, 1'b0, 43, Halfwords - 1, 1'b0, packet_pc(44, 0));
    expect_miss("stub whose edge instruction faults");

    // fence.i clears everything, and nothing fills until a back-end redirect
    fence_i = 1'b1;
    @(posedge clk);
    #1 fence_i = 1'b0;
    lookup(packet_pc(2, 0), PpnA, 1'b0, 2, Halfwords - 1, 1'b0, packet_pc(3, 0));
    expect_miss("after fence.i");
    pc = packet_pc(14, 0);
    fill(7, pc, PpnA, 0, 1'b0, 2, Halfwords - 1, no_cfi());
    lookup(pc, PpnA, 1'b0, 7, Halfwords - 1, 1'b0, packet_pc(15, 0));
    expect_miss("fill inside the fence.i window");
    backend_redirect = 1'b1;
    @(posedge clk);
    #1 backend_redirect = 1'b0;
    fill(7, pc, PpnA, 0, 1'b0, 2, Halfwords - 1, no_cfi());
    lookup(pc, PpnA, 1'b0, 7, Halfwords - 1, 1'b0, packet_pc(15, 0));
    expect_hit("fill after the redirect", 7, 0, 2, 1'b0);

    // A back-end redirect in the cycle of the fence.i pulse ends the stop as well
    fence_i = 1'b1;
    backend_redirect = 1'b1;
    @(posedge clk);
    #1 fence_i = 1'b0;
    backend_redirect = 1'b0;
    #1;
    checks++;
    if (fill_blocked !== 1'b0) fail("fills blocked after fence.i with its redirect");
    lookup(pc, PpnA, 1'b0, 7, Halfwords - 1, 1'b0, packet_pc(15, 0));
    expect_miss("after fence.i with its redirect");
    fill(7, pc, PpnA, 0, 1'b0, 2, Halfwords - 1, no_cfi());
    lookup(pc, PpnA, 1'b0, 7, Halfwords - 1, 1'b0, packet_pc(15, 0));
    expect_hit("fill after fence.i with its redirect", 7, 0, 2, 1'b0);

    // Two copies of one block, installed because both missed before the first was written. The
    // lookup serves the lowest way and removes the other copy.
    pc = packet_pc(30, 0);
    fill(30, pc, PpnA, 0, 1'b0, 3, 2, branch_at(2));
    fill(31, pc, PpnA, 0, 1'b0, 3, 2, branch_at(2));
    lookup(pc, PpnA, 1'b0, 30, 2, 1'b1, sq_target_expand(pc, '{lo: '0, carry: SqCarrySame}),
           branch_at(2));
    expect_hit("first of two copies", 30, 0, 3, 1'b0);
    checks++;
    if ($countones(dut.first) != 2) fail("two copies were not installed");
    @(posedge clk);
    #1;
    lookup(pc, PpnA, 1'b0, 30, 2, 1'b1, sq_target_expand(pc, '{lo: '0, carry: SqCarrySame}),
           branch_at(2));
    expect_hit("one copy left", 30, 0, 3, 1'b0);
    checks++;
    if ($countones(dut.first) != 1) fail("second copy of a block still valid after its lookup");

    // Fills beside lookups. Block 60 in bank 0 is looked up in every cycle while other blocks
    // are filled. Block 61 lies in bank 1 and is written in the cycle after its row reaches the
    // buffer. Block 62 lies in another set of bank 0 and block 63 in block 60's own set, so both
    // wait for a cycle without a lookup, and a row that meets the full buffer is dropped.
    begin
      sq_vaddr_t read_pc;
      int written_at;
      read_pc   = packet_pc(24, 0);
      model_buf = 1'b0;
      fill(60, read_pc, PpnA, 0, 1'b0, 3, Halfwords - 1, no_cfi());
      begin
        sq_uop_t row[$];
        for (int number = 0; number < 3; number++) begin
          row.push_back(make_uop(60, number, 0));
          row[number].ftq_idx = sq_ftq_idx_t'(60);
        end
        model_uops[read_pc] = row;
      end
      lookup(read_pc, PpnA, 1'b0, 60, Halfwords - 1, 1'b0, packet_pc(25, 0));
      expect_model_hit("block read beside the fills", read_pc);

      pc = packet_pc(25, 0);
      fill_beside_reads("other bank", 61, pc, 2, read_pc, 60, 6, written_at);
      checks++;
      if (written_at != 2 || model_buf)
        fail($sformatf("other bank: written in cycle %0d", written_at));
      lookup(pc, PpnA, 1'b0, 61, Halfwords - 1, 1'b0, packet_pc(26, 0));
      expect_model_hit("filled beside a lookup of the other bank", pc);

      pc = packet_pc(26, 0);
      fill_beside_reads("same bank", 62, pc, 3, read_pc, 60, 6, written_at);
      checks++;
      if (written_at != -1 || !model_buf)
        fail($sformatf("same bank: written in cycle %0d during the lookups", written_at));
      @(posedge clk);
      #1;
      checks++;
      if (dut.buf_valid !== 1'b0) fail("same bank: not written in a cycle without a lookup");
      model_buf = 1'b0;
      lookup(pc, PpnA, 1'b0, 62, Halfwords - 1, 1'b0, packet_pc(27, 0));
      expect_model_hit("filled after the lookups of its bank", pc);

      pc = packet_pc(24 + Sets, 0);
      fill_beside_reads("same set", 63, pc, 1, read_pc, 60, 5, written_at);
      checks++;
      if (written_at != -1 || !model_buf) fail("same set: written during the lookups");
      fill_beside_reads("full buffer", 64, packet_pc(27, 0), 2, read_pc, 60, 4, written_at);
      checks++;
      if (written_at != -1 || model_buf_pc !== pc)
        fail("full buffer: the waiting line was replaced or written");
      @(posedge clk);
      #1;
      model_buf = 1'b0;
      lookup(pc, PpnA, 1'b0, 63, Halfwords - 1, 1'b0, packet_pc(25 + Sets, 0));
      expect_model_hit("filled into the set of the lookups", pc);
      lookup(packet_pc(27, 0), PpnA, 1'b0, 64, Halfwords - 1, 1'b0, packet_pc(28, 0));
      expect_miss("row dropped at the full buffer");
      lookup(read_pc, PpnA, 1'b0, 60, Halfwords - 1, 1'b0, packet_pc(25, 0));
      expect_model_hit("block read beside the fills, after them", read_pc);
    end

    // Disabled: no hit
    enable = 1'b0;
    lookup(pc, PpnA, 1'b0, 7, Halfwords - 1, 1'b0, packet_pc(15, 0));
    expect_miss("disabled");
    enable = 1'b1;

    $display("tb_uopc %s: %0d checks, %0d errors", Small ? "small" : "large", checks, errors);
    if (errors != 0 || checks < 147) $fatal(1, "tb_uopc FAILED");
    $display("tb_uopc PASSED");
    $finish;
  end

endmodule
