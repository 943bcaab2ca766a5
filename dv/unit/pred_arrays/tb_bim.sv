// Unit testbench of the bimodal predictor against a behavioural model of its counter rows
module tb_bim;
  import sq_pkg::*;

  parameter bit Small = 1'b0;
  parameter int unsigned RandomCycles = 20000;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;
  localparam int unsigned Banks = Cfg.PredBanks;
  localparam int unsigned PacketBits = $clog2(Cfg.FetchBytes);
  localparam int unsigned IndexBits = $clog2(Cfg.BimRows);
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned RowBits = IndexBits - BankBits;
  localparam int unsigned Rows = Cfg.BimRows / Banks;
  localparam int unsigned Depth = Cfg.UpdQueueDepth;
  localparam int unsigned HoldDepth = 2;
  localparam int unsigned HoldLatency = Cfg.UpdMaxWait + 1;
  localparam int unsigned HwIdxBits = $clog2(Halfwords);
  localparam int unsigned HashBits = HwIdxBits;

  typedef logic [Halfwords-1:0] counter_row_t;

  // DUT
  logic clk;
  logic rst_n;
  logic enable;
  logic req_want;
  logic req_valid;
  logic aged;
  sq_vaddr_t req_pc;
  logic resp_valid;
  counter_row_t resp_p;
  counter_row_t resp_h;
  sq_hw_t [1:0] resp_offset;
  logic [1:0][BimWriteCountBits-1:0] resp_writes;
  sq_pred_update_t update;
  logic drop;
  logic busy;

  sq_bim #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .enable_i     (enable),
      .req_valid_i  (req_valid || req_killed),
      .req_kill_i   (req_killed && !req_valid),
      .req_pc_i     (req_pc),
      .resp_valid_o (resp_valid),
      .resp_p_o     (resp_p),
      .resp_h_o     (resp_h),
      .resp_offset_i(resp_offset),
      .resp_writes_o(resp_writes),
      .update_i     (update),
      .drop_o       (drop),
      .busy_o       (busy),
      .aged_o       (aged)
  );

  // Like the BPU, the testbench makes no prediction read while an update is aged
  assign req_valid = req_want && !aged;

  // Requests that a late redirect kills, from a generator of their own so that the stimulus stays
  // as it was. A killed request reads nothing.
  logic [7:0] kill_lfsr_q;
  logic req_killed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_lfsr_q <= 8'h5a;
    else kill_lfsr_q <= {kill_lfsr_q[6:0], ^(kill_lfsr_q & 8'hb8)};
  end

  assign req_killed = kill_lfsr_q[2:0] == '0;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // SRAM pins and the update/prediction bank use
  logic [Banks-1:0] p_req;
  logic [Banks-1:0] p_we;
  logic [Banks-1:0][RowBits-1:0] p_addr;
  counter_row_t [Banks-1:0] p_wdata;
  logic [Banks-1:0] h_req;
  logic [Banks-1:0] h_we;
  logic [Banks-1:0][RowBits-1:0] h_addr;
  counter_row_t [Banks-1:0] h_wdata;
  logic [Banks-1:0] bank_update;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_probe_bank
    assign p_req[bank]   = dut.u_array.g_bank[bank].g_lane[1].u_ram.req_i;
    assign p_we[bank]    = dut.u_array.g_bank[bank].g_lane[1].u_ram.we_i;
    assign p_addr[bank]  = dut.u_array.g_bank[bank].g_lane[1].u_ram.addr_i;
    assign p_wdata[bank] = dut.u_array.g_bank[bank].g_lane[1].u_ram.wdata_i;
    assign h_req[bank]   = dut.u_array.g_bank[bank].g_lane[0].u_ram.req_i;
    assign h_we[bank]    = dut.u_array.g_bank[bank].g_lane[0].u_ram.we_i;
    assign h_addr[bank]  = dut.u_array.g_bank[bank].g_lane[0].u_ram.addr_i;
    assign h_wdata[bank] = dut.u_array.g_bank[bank].g_lane[0].u_ram.wdata_i;
  end
  assign bank_update = dut.bank_update;

  // Reference rows and expected updates
  typedef struct {
    logic [1:0]   valid;
    sq_hw_t [1:0] offset;
    logic [1:0]   taken;
    logic [1:0]   counted;
  } exp_update_t;

  typedef logic [BimWriteCountBits-1:0] write_count_t;

  typedef exp_update_t exp_queue_t[$];

  counter_row_t model_p[int];
  counter_row_t model_h[int];
  exp_queue_t pending[int];
  write_count_t model_queued[int];
  write_count_t model_written[int];
  write_count_t exp_writes[Halfwords];

  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned sent;
  int unsigned filtered;
  int unsigned resent;
  int unsigned landed;
  int unsigned p_flips;
  int unsigned dropped;
  int unsigned held;
  int unsigned checked_reads;
  int unsigned taken_bits_seen;
  int unsigned hold_log[$];
  int unsigned land_log[$];
  int unsigned sweep_cycles;

  function automatic int unsigned row_of(input sq_vaddr_t pc);
    return int'(pc[PacketBits+:IndexBits]);
  endfunction

  // Count bucket of a branch: the bank, and the low row bits with the position bits reversed
  // into them
  function automatic int unsigned bucket_of(input int unsigned row, input int unsigned offset);
    int unsigned hash;
    hash = (row / Banks) % (1 << HashBits);
    for (int unsigned bit_idx = 0; bit_idx < HwIdxBits; bit_idx++) begin
      if (offset[bit_idx]) hash = hash ^ (1 << (HashBits - 1 - bit_idx));
    end
    return hash * Banks + row % Banks;
  endfunction

  function automatic write_count_t get_queued(input int unsigned bucket);
    return model_queued.exists(int'(bucket)) ? model_queued[int'(bucket)] : '0;
  endfunction

  function automatic write_count_t get_written(input int unsigned bucket);
    return model_written.exists(int'(bucket)) ? model_written[int'(bucket)] : '0;
  endfunction

  function automatic counter_row_t get_p(input int unsigned row);
    return model_p.exists(int'(row)) ? model_p[int'(row)] : '0;
  endfunction

  function automatic counter_row_t get_h(input int unsigned row);
    return model_h.exists(int'(row)) ? model_h[int'(row)] : '0;
  endfunction

  function automatic int pending_total();
    int total;
    total = 0;
    foreach (pending[key]) total += pending[key].size();
    return total;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Filter: a branch is left out when its counter already sat strongly on the outcome and no
  // counted update of its bucket was queued since or unwritten at the read, or when it lies behind
  // the block end. Counted branches are those that the captured counters say will change.
  function automatic exp_update_t ref_update(input sq_pred_update_t upd);
    exp_update_t result;
    for (int slot = 0; slot < 2; slot++) begin
      logic captured;
      logic settled;
      logic branch;
      logic stale;
      captured = upd.meta.bim.valid[slot] && upd.pred_slots[slot].valid &&
          upd.pred_slots[slot].offset == upd.pd.cfi[slot].offset;
      settled = upd.meta.bim.p[slot] == upd.br_taken[slot] &&
          upd.meta.bim.h[slot] == upd.br_taken[slot];
      branch = upd.valid && upd.pd.cfi[slot].valid && upd.pd.cfi[slot].kind == SqCfiBranch &&
          upd.pd.cfi[slot].offset <= upd.end_offset;
      stale = get_queued(bucket_of(row_of(upd.pc), int'(upd.pd.cfi[slot].offset))) !=
          upd.meta.bim.writes[slot];
      result.valid[slot] = branch && !(captured && settled && !stale);
      result.counted[slot] = branch && !(captured && settled);
      result.offset[slot] = upd.pd.cfi[slot].offset;
      result.taken[slot] = upd.br_taken[slot];
    end
    return result;
  endfunction

  task automatic count_branches(input exp_update_t upd, input int unsigned row,
                                input logic written);
    for (int slot = 0; slot < 2; slot++) begin
      if (upd.counted[slot]) begin
        int unsigned bucket;
        bucket = bucket_of(row, int'(upd.offset[slot]));
        if (written) model_written[int'(bucket)] = get_written(bucket) + 1'b1;
        else model_queued[int'(bucket)] = get_queued(bucket) + 1'b1;
      end
    end
  endtask

  // Split counter: H takes the outcome, P follows a wrong outcome on a weak counter
  task automatic apply(input exp_update_t upd, inout counter_row_t p, inout counter_row_t h);
    for (int slot = 0; slot < 2; slot++) begin
      if (upd.valid[slot]) begin
        int pos;
        pos = int'(upd.offset[slot]);
        case ({
          p[pos], h[pos], upd.taken[slot]
        })
          3'b001:  h[pos] = 1'b1;
          3'b011: begin
            p[pos] = 1'b1;
            h[pos] = 1'b1;
          end
          3'b010:  h[pos] = 1'b0;
          3'b100: begin
            p[pos] = 1'b0;
            h[pos] = 1'b0;
          end
          3'b101:  h[pos] = 1'b1;
          3'b110:  h[pos] = 1'b0;
          default: ;
        endcase
      end
    end
  endtask

  // Stimulus
  sq_vaddr_t   upper_pool[2];
  int unsigned row_span;

  function automatic sq_vaddr_t random_pc(input int bank);
    sq_vaddr_t   pc;
    int unsigned row;
    pc  = upper_pool[$urandom_range(1)];
    row = $urandom_range(row_span - 1);
    if (bank >= 0) row = (row & ~(Banks - 1)) | unsigned'(bank);
    pc[PacketBits+:IndexBits] = IndexBits'(row);
    pc[PacketBits-1:0] = PacketBits'({$urandom_range(Halfwords - 1), 1'b0});
    return pc;
  endfunction

  function automatic sq_pred_update_t random_update(input int bank, input logic force_send);
    sq_pred_update_t upd;
    int unsigned offset;
    counter_row_t p;
    counter_row_t h;
    upd = '0;
    upd.valid = 1'b1;
    upd.pc = random_pc(bank);
    offset = int'(upd.pc[PacketBits-1:1]);
    p = get_p(row_of(upd.pc));
    h = get_h(row_of(upd.pc));
    for (int slot = 0; slot < 2; slot++) begin
      offset = offset + $urandom_range(1);
      if (offset >= Halfwords || $urandom_range(3) == 0) break;
      upd.pd.cfi[slot].valid = 1'b1;
      upd.pd.cfi[slot].offset = sq_hw_t'(offset);
      upd.pd.cfi[slot].kind = ($urandom_range(3) != 0) ? SqCfiBranch :
          sq_cfi_e'($urandom_range(7, 2));
      upd.br_taken[slot] = $urandom_range(1);
      // Prediction-time counters: mostly the model's current state
      upd.pred_slots[slot].valid = $urandom_range(7) != 0;
      upd.pred_slots[slot].offset = ($urandom_range(7) != 0) ? sq_hw_t'(offset) :
          sq_hw_t'($urandom);
      upd.pred_slots[slot].kind = upd.pd.cfi[slot].kind;
      upd.meta.bim.valid[slot] = $urandom_range(7) != 0;
      upd.meta.bim.p[slot] = ($urandom_range(7) != 0) ? p[offset] : 1'($urandom);
      upd.meta.bim.h[slot] = ($urandom_range(7) != 0) ? h[offset] : 1'($urandom);
      // Mostly no counted update since the read, so that the filter skips some branches
      upd.meta.bim.writes[slot] = ($urandom_range(3) != 0) ?
          get_queued(bucket_of(row_of(upd.pc), offset)) : write_count_t'($urandom);
      offset++;
    end
    if (force_send) begin
      upd.pd.cfi[0].valid = 1'b1;
      upd.pd.cfi[0].offset = upd.pc[PacketBits-1:1];
      upd.pd.cfi[0].kind = SqCfiBranch;
      upd.meta.bim.valid[0] = 1'b0;
    end
    upd.taken = $urandom_range(1);
    // Block end at or after the start, so branches behind it are not trained
    upd.end_offset = sq_hw_t'($urandom_range(Halfwords - 1, int'(upd.pc[PacketBits-1:1])));
    upd.target = {$urandom, $urandom};
    upd.mispredict = $urandom_range(1);
    return upd;
  endfunction

  // Checker, in the middle of every cycle
  logic exp_valid;
  logic exp_read;
  counter_row_t exp_p;
  counter_row_t exp_h;
  logic sweep_seen;

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_p.delete();
      model_h.delete();
      pending.delete();
      model_queued.delete();
      model_written.delete();
      exp_valid = 1'b0;
      exp_read = 1'b0;
      sweep_seen = 1'b0;
      sweep_cycles = 0;
      if (resp_valid || drop) fail("response or drop while in reset");
    end else begin
      // Response to the read of the previous cycle
      if (resp_valid !== exp_valid) begin
        fail($sformatf("resp_valid %b, expected %b", resp_valid, exp_valid));
      end else if (exp_valid) begin
        checked_reads++;
        for (int slot = 0; slot < 2; slot++) begin
          if (resp_writes[slot] !== exp_writes[resp_offset[slot]]) begin
            fail($sformatf(
                 "slot %0d write count %0d at offset %0d, expected %0d",
                 slot,
                 resp_writes[slot],
                 resp_offset[slot],
                 exp_writes[resp_offset[slot]]
                 ));
          end
        end
        taken_bits_seen += $countones(resp_p);
        if (resp_p !== exp_p || resp_h !== exp_h) begin
          fail($sformatf("read P %b H %b, expected P %b H %b", resp_p, resp_h, exp_p, exp_h));
        end
      end else if (resp_p != '0 || resp_h != '0 || resp_writes != '0) begin
        fail("counter bits without a response");
      end

      // Sweep: both arrays of every bank write zero
      if (busy) begin
        sweep_cycles++;
        sweep_seen = 1'b1;
        if (p_req != '1 || p_we != '1 || h_req != '1 || h_we != '1)
          fail("sweep does not write every bank");
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          if (p_wdata[bank] != '0 || h_wdata[bank] != '0 ||
              p_addr[bank] != RowBits'(sweep_cycles - 1) || h_addr[bank] != RowBits'(sweep_cycles - 1)) begin
            fail("sweep writes a wrong row or data");
          end
        end
      end else if (sweep_seen) begin
        sweep_seen = 1'b0;
        if (sweep_cycles != Rows) fail($sformatf("sweep took %0d cycles", sweep_cycles));
      end

      // Update writes of this cycle land in the model
      if (!busy) begin
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          if (bank_update[bank] && !h_req[bank]) fail("update without an H access");
          if (p_we[bank] && !(h_req[bank] && h_we[bank])) fail("P written without H");
          if (h_req[bank] && h_we[bank]) begin
            int unsigned  row;
            counter_row_t p;
            counter_row_t h;
            exp_update_t  expected;
            row = h_addr[bank] * Banks + bank;
            if (!pending.exists(int'(row)) || pending[int'(row)].size() == 0) begin
              fail($sformatf("unexpected write to row %0d", row));
            end else begin
              expected = pending[int'(row)].pop_front();
              p = get_p(row);
              h = get_h(row);
              apply(expected, p, h);
              if (h_wdata[bank] !== h) begin
                fail($sformatf("row %0d H written %b, expected %b", row, h_wdata[bank], h));
              end
              if (p_req[bank]) begin
                if (p_addr[bank] != h_addr[bank] || p_wdata[bank] !== p) begin
                  fail($sformatf("row %0d P written %b, expected %b", row, p_wdata[bank], p));
                end
                if (p == get_p(row)) fail("P written without a change");
                p_flips++;
              end else if (p != get_p(row)) begin
                fail($sformatf("row %0d P kept %b, expected %b", row, get_p(row), p));
              end
              model_p[int'(row)] = p;
              model_h[int'(row)] = h;
              count_branches(expected, row, 1'b1);
              landed++;
              land_log.push_back(cycle);
            end
          end
        end
      end

      // Read issued in this cycle. An aged update holds the read, and a held cycle always issues.
      exp_read  = req_valid;
      exp_valid = req_valid && enable && !busy;
      if (exp_valid && bank_update[req_pc[PacketBits+:BankBits]]) begin
        fail("update on the bank of a prediction read");
      end
      if (req_want && aged) begin
        held++;
        hold_log.push_back(cycle);
        if (bank_update == '0) fail("prediction held with no update issued");
      end
      exp_p = get_p(row_of(req_pc));
      exp_h = get_h(row_of(req_pc));
      for (int unsigned pos = 0; pos < Halfwords; pos++) begin
        exp_writes[pos] = get_written(bucket_of(row_of(req_pc), pos));
      end

      // Update of this cycle
      if (update.valid) begin
        exp_update_t expected;
        expected = ref_update(update);
        if (drop && expected.valid == '0) fail("drop of an update that changes nothing");
        if (expected.valid == '0) begin
          filtered++;
        end else begin
          sent++;
          if ((expected.valid & ~expected.counted) != '0) resent++;
          if (drop) begin
            dropped++;
          end else begin
            if (busy) fail("update accepted during the sweep");
            pending[row_of(update.pc)].push_back(expected);
            count_branches(expected, row_of(update.pc), 1'b0);
          end
        end
      end else if (drop) begin
        fail("drop without an update");
      end
    end
  end

  // Drivers
  task automatic idle();
    req_want = 1'b0;
    update   = '0;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    for (int slot = 0; slot < 2; slot++)
      resp_offset[slot] = sq_hw_t'($urandom_range(Halfwords - 1));
  endtask

  task automatic do_reset(input int unsigned cycles);
    rst_n = 1'b0;
    idle();
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  task automatic drain();
    int unsigned waited;
    idle();
    waited = 0;
    while (pending_total() != 0 && waited < 200) begin
      step();
      waited++;
    end
    step();
    if (pending_total() != 0) fail("updates never landed");
  endtask

  task automatic wait_sweep();
    idle();
    step();
    while (busy) step();
  endtask

  task automatic random_traffic(input int unsigned cycles, input int unsigned update_pct,
                                input logic one_bank);
    int bank;
    bank = one_bank ? int'($urandom_range(Banks - 1)) : -1;
    for (int unsigned i = 0; i < cycles; i++) begin
      req_want = $urandom_range(99) < 80;
      req_pc   = random_pc(bank);
      enable   = $urandom_range(99) != 0;
      update   = '0;
      if ($urandom_range(99) < update_pct) begin
        update = random_update((one_bank && $urandom_range(1) == 0) ? bank : -1, 1'b0);
      end
      step();
    end
    idle();
  endtask

  task automatic read_all();
    enable = 1'b1;
    for (int unsigned row = 0; row < Cfg.BimRows; row++) begin
      req_want = 1'b1;
      req_pc = upper_pool[0];
      req_pc[PacketBits+:IndexBits] = IndexBits'(row);
      step();
    end
    idle();
    step();
  endtask

  // An update behind reads of its bank holds the prediction once it has waited, for its read and,
  // still aged, for its write two cycles later
  task automatic hold_test();
    int unsigned bank;
    int unsigned start;
    int unsigned held_before;
    drain();
    bank = $urandom_range(Banks - 1);
    enable = 1'b1;
    req_want = 1'b1;
    req_pc = random_pc(int'(bank));
    update = random_update(int'(bank), 1'b1);
    held_before = held;
    hold_log.delete();
    land_log.delete();
    step();
    start  = cycle;
    update = '0;
    repeat (2 * HoldLatency + 4) step();
    idle();
    if (land_log.size() != 1 || land_log[0] != start + HoldLatency + 2) begin
      fail($sformatf(
           "update behind reads of its bank landed %0d times, first after %0d cycles",
           land_log.size(),
           (land_log.size() > 0) ? land_log[0] - start : 0
           ));
    end
    if (hold_log.size() != 2 || hold_log[0] != start + HoldLatency ||
        hold_log[1] != land_log[0]) begin
      fail("read-modify-write did not hold exactly two predictions, at its read and its write");
    end
    drain();
  endtask

  task automatic drop_test();
    int unsigned bank;
    int unsigned dropped_before;
    drain();
    bank = $urandom_range(Banks - 1);
    enable = 1'b1;
    req_want = 1'b1;
    req_pc = random_pc(int'(bank));
    dropped_before = dropped;
    for (int unsigned i = 0; i <= Depth + HoldDepth; i++) begin
      update = random_update(int'(bank), 1'b1);
      step();
    end
    update = '0;
    if (dropped != dropped_before + 1) begin
      fail($sformatf(
           "%0d drops for %0d updates into an empty queue of %0d and %0d holding registers",
           dropped - dropped_before,
           Depth + HoldDepth + 1,
           Depth,
           HoldDepth
           ));
    end
    repeat (2 * Depth * (HoldLatency + 1) + 4) step();
    idle();
    if (pending_total() != 0) fail("queued updates did not land behind a busy bank");
  endtask

  // The youngest entry of a full queue issues as soon as its bank is free, ahead of older
  // entries that wait behind prediction reads of their bank
  task automatic youngest_test();
    int unsigned busy_bank;
    int unsigned free_bank;
    int unsigned start;
    drain();
    busy_bank = $urandom_range(Banks - 1);
    free_bank = (busy_bank + 1) % Banks;
    enable = 1'b1;
    req_want = 1'b1;
    req_pc = random_pc(int'(busy_bank));
    land_log.delete();
    start = cycle + 1;
    for (int unsigned i = 0; i < Depth; i++) begin
      update = random_update(int'(i + 1 < Depth ? busy_bank : free_bank), 1'b1);
      step();
    end
    update = '0;
    repeat (HoldLatency) step();
    if (land_log.size() == 0 || land_log[0] >= start + HoldLatency) begin
      fail($sformatf("update for a free bank waited behind %0d older ones", Depth - 1));
    end
    idle();
    drain();
  endtask

  // Older updates of one row and a youngest one of another row, all behind reads of their bank.
  // Once aged they hold the prediction until every one has landed, one bank access per held cycle.
  task automatic aged_youngest_test();
    int unsigned bank;
    int unsigned start;
    sq_pred_update_t blocked;
    sq_pred_update_t youngest;
    drain();
    bank = $urandom_range(Banks - 1);
    enable = 1'b1;
    req_want = 1'b1;
    req_pc = random_pc(int'(bank));
    blocked = random_update(int'(bank), 1'b1);
    youngest = random_update(int'(bank), 1'b1);
    while (row_of(youngest.pc) == row_of(blocked.pc)) youngest = random_update(int'(bank), 1'b1);
    hold_log.delete();
    land_log.delete();
    for (int unsigned i = 0; i + 1 < Depth; i++) begin
      update = blocked;
      step();
    end
    update = youngest;
    step();
    start  = cycle;
    update = '0;
    repeat (HoldLatency + 3 * Depth + 2) step();
    if (land_log.size() != Depth || pending_total() != 0) begin
      fail($sformatf("%0d of %0d aged updates landed behind reads", land_log.size(), Depth));
    end
    if (hold_log.size() != 2 * Depth) begin
      fail($sformatf("%0d predictions held for %0d read-modify-writes", hold_log.size(), Depth));
    end
    idle();
    drain();
  endtask

  // A loop through consecutive packets: prediction reads packet k while the update of packet k
  // enters the queue. Every update changes its row, and the queue must take one per cycle with no
  // drop and no held prediction, because its read and write fall in banks that prediction leaves
  // free.
  task automatic stream_test(input int unsigned blocks);
    sq_vaddr_t base;
    sq_vaddr_t pc;
    sq_pred_update_t upd;
    int unsigned dropped_before;
    int unsigned held_before;
    int unsigned landed_before;
    int unsigned first;
    drain();
    base = upper_pool[$urandom_range(1)];
    base[PacketBits-1:0] = '0;
    base[PacketBits+:IndexBits] = IndexBits'($urandom);
    enable = 1'b1;
    land_log.delete();
    dropped_before = dropped;
    held_before = held;
    landed_before = landed;
    first = cycle + 1;
    for (int unsigned block = 0; block < blocks; block++) begin
      pc = base + sq_vaddr_t'(block * Cfg.FetchBytes);
      upd = '0;
      upd.valid = 1'b1;
      upd.pc = pc;
      upd.pd.cfi[0].valid = 1'b1;
      upd.pd.cfi[0].offset = sq_hw_t'($urandom_range(Halfwords - 1));
      upd.pd.cfi[0].kind = SqCfiBranch;
      upd.br_taken[0] = $urandom_range(1);
      upd.end_offset = sq_hw_t'(Halfwords - 1);
      req_want = 1'b1;
      req_pc = pc;
      update = upd;
      step();
    end
    idle();
    drain();
    if (dropped != dropped_before || held != held_before) begin
      fail($sformatf(
           "stream of %0d updates: %0d dropped, %0d predictions held",
           blocks,
           dropped - dropped_before,
           held - held_before
           ));
    end
    if (landed - landed_before != blocks || land_log.size() != blocks) begin
      fail($sformatf("stream of %0d updates: %0d landed", blocks, landed - landed_before));
    end else begin
      if (land_log[0] > first + 3)
        fail($sformatf("first update landed after %0d cycles", land_log[0] - first));
      for (int unsigned i = 1; i < blocks; i++) begin
        if (land_log[i] != land_log[i-1] + 1) begin
          fail($sformatf(
               "stream update %0d landed %0d cycles after the one before",
               i,
               land_log[i] - land_log[i-1]
               ));
          break;
        end
      end
    end
  endtask

  // Train one branch: not-taken, taken, taken must move the counter to strongly taken
  task automatic counter_test();
    sq_pred_update_t upd;
    counter_row_t p;
    counter_row_t h;
    drain();
    upd = random_update(-1, 1'b1);
    upd.pd.cfi[1].valid = 1'b0;
    for (int i = 0; i < 3; i++) begin
      upd.br_taken[0] = i != 0;
      update = upd;
      step();
      update = '0;
      drain();
    end
    p = get_p(row_of(upd.pc));
    h = get_h(row_of(upd.pc));
    if (!p[upd.pd.cfi[0].offset] || !h[upd.pd.cfi[0].offset]) fail("counter not strongly taken");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < 2; i++) upper_pool[i] = {$urandom, $urandom};
    row_span = 16;
    errors   = 0;
    enable   = 1'b1;
    req_pc   = '0;
    idle();

    do_reset(3);
    for (int unsigned i = 0; i < 20; i++) begin
      req_want = 1'b1;
      req_pc   = random_pc(-1);
      update   = random_update(-1, 1'b1);
      step();
    end
    wait_sweep();
    if (dropped == 0) fail("no update dropped during the sweep");
    read_all();

    for (int unsigned i = 0; i < 8; i++) hold_test();
    for (int unsigned i = 0; i < 4; i++) drop_test();
    for (int unsigned i = 0; i < 4; i++) youngest_test();
    for (int unsigned i = 0; i < 4; i++) aged_youngest_test();
    for (int unsigned i = 0; i < 4; i++) counter_test();
    for (int unsigned i = 0; i < 4; i++) stream_test(64 + 16 * i);

    random_traffic(RandomCycles / 2, 60, 1'b0);
    drain();
    random_traffic(RandomCycles / 4, 90, 1'b1);
    drain();
    row_span = Cfg.BimRows;
    random_traffic(RandomCycles / 4, 70, 1'b0);
    drain();
    read_all();

    // Reset in mid-traffic: the sweep must clear what was written
    row_span = 16;
    random_traffic(500, 70, 1'b0);
    #3;
    do_reset(2);
    wait_sweep();
    read_all();
    random_traffic(2000, 60, 1'b0);
    drain();
    read_all();

    $display(
        "tb_bim: small %0d, %0d updates sent (%0d for a stale count), %0d filtered, %0d landed (%0d with P flips), %0d dropped, %0d reads checked (%0d P bits set), %0d held",
        Small, sent, resent, filtered, landed, p_flips, dropped, checked_reads, taken_bits_seen,
        held);
    if (errors != 0 || landed == 0 || p_flips == 0 || filtered == 0 || resent == 0 ||
        taken_bits_seen == 0 || held == 0) begin
      $error("tb_bim FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_bim PASSED");
    $finish;
  end

endmodule
