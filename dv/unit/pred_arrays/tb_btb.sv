// Unit testbench of the main BTB against a behavioural model of its sets
module tb_btb;
  import sq_pkg::*;

  parameter bit Small = 1'b0;
  parameter int unsigned RandomCycles = 20000;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int unsigned Ways = Cfg.BtbWays;
  localparam int unsigned Banks = Cfg.PredBanks;
  localparam int unsigned PacketBits = $clog2(Cfg.FetchBytes);
  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;
  localparam int unsigned SetBits = $clog2(Cfg.BtbSets);
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned RowBits = SetBits - BankBits;
  localparam int unsigned Rows = Cfg.BtbSets / Banks;
  localparam int unsigned TagLsb = PacketBits + SetBits;
  localparam int unsigned Depth = Cfg.UpdQueueDepth;
  localparam int unsigned HoldLatency = Cfg.UpdMaxWait + 1;

  // DUT
  logic clk;
  logic rst_n;
  logic enable;
  logic req_want;
  logic req_valid;
  logic aged;
  sq_vaddr_t req_pc;
  logic resp_valid;
  logic resp_hit;
  logic [1:0] resp_way;
  sq_btb_entry_t resp_entry;
  sq_pred_update_t update;
  logic drop;
  logic busy;

  sq_btb #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .enable_i    (enable),
      .req_valid_i (req_valid || req_killed),
      .req_kill_i  (req_killed && !req_valid),
      .req_pc_i    (req_pc),
      .resp_valid_o(resp_valid),
      .resp_hit_o  (resp_hit),
      .resp_way_o  (resp_way),
      .resp_entry_o(resp_entry),
      .update_i    (update),
      .drop_o      (drop),
      .busy_o      (busy),
      .aged_o      (aged)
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

  // SRAM pins
  logic [Banks-1:0][Ways-1:0] sram_req;
  logic [Banks-1:0][Ways-1:0] sram_we;
  logic [Banks-1:0][Ways-1:0][RowBits-1:0] sram_addr;
  sq_btb_entry_t [Banks-1:0][Ways-1:0] sram_wdata;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_probe_bank
    for (genvar way = 0; way < Ways; way++) begin : g_probe_way
      assign sram_req[bank][way]   = dut.u_array.g_bank[bank].g_lane[way].u_ram.req_i;
      assign sram_we[bank][way]    = dut.u_array.g_bank[bank].g_lane[way].u_ram.we_i;
      assign sram_addr[bank][way]  = dut.u_array.g_bank[bank].g_lane[way].u_ram.addr_i;
      assign sram_wdata[bank][way] = dut.u_array.g_bank[bank].g_lane[way].u_ram.wdata_i;
    end
  end

  // Reference table and expected writes
  typedef struct {
    logic fixed_way;
    logic [1:0] way;
    sq_btb_entry_t entry;
  } exp_write_t;

  typedef exp_write_t exp_queue_t[$];

  sq_btb_entry_t table_model[int];
  exp_queue_t pending[int];

  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned sent;
  int unsigned landed;
  int unsigned dropped;
  int unsigned held;
  int unsigned hits;
  int unsigned checked_reads;
  int unsigned last_land_cycle;
  int unsigned last_hold_cycle;
  int unsigned hold_log[$];
  int unsigned merged;
  int unsigned empty_taken;
  int unsigned land_log[$];
  int unsigned sweep_cycles;

  function automatic int unsigned set_of(input sq_vaddr_t pc);
    return int'(pc[PacketBits+:SetBits]);
  endfunction

  function automatic logic [BtbTagBits-1:0] ref_tag(input sq_vaddr_t pc);
    logic [ VaddrBits-1:0] rest;
    logic [BtbTagBits-1:0] tag;
    rest = pc >> TagLsb;
    tag  = '0;
    while (rest != '0) begin
      tag  = tag ^ rest[BtbTagBits-1:0];
      rest = rest >> BtbTagBits;
    end
    // start halfword, bit 1 of the PC into the top tag bit and downwards
    for (int b = 1; b < PacketBits; b++) tag[BtbTagBits-b] = tag[BtbTagBits-b] ^ pc[b];
    return tag;
  endfunction

  function automatic sq_btb_entry_t model_get(input int unsigned set, input int unsigned way);
    int key;
    key = int'(set * Ways + way);
    if (table_model.exists(key)) return table_model[key];
    return '0;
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

  // Lookup as the BPU must see it
  function automatic void ref_lookup(input sq_vaddr_t pc, output logic hit, output logic [1:0] way,
                                     output sq_btb_entry_t entry);
    sq_btb_entry_t stored;
    sq_hw_t start;
    int kept;
    hit   = 1'b0;
    way   = '0;
    entry = '0;
    start = sq_hw_t'(pc[PacketBits-1:1]);
    for (int unsigned candidate = 0; candidate < Ways; candidate++) begin
      stored = model_get(set_of(pc), candidate);
      if (!hit && stored.tag == ref_tag(
              pc
          ) && (stored.slots[0].valid || stored.slots[1].valid)) begin
        hit = 1'b1;
        way = 2'(candidate);
      end
    end
    if (!hit) return;
    stored = model_get(set_of(pc), way);
    entry.tag = stored.tag;
    kept = 0;
    for (int slot = 0; slot < 2; slot++) begin
      if (stored.slots[slot].valid && stored.slots[slot].offset >= start) begin
        entry.slots[kept] = stored.slots[slot];
        kept++;
      end
    end
    entry.cut = stored.cut && kept == 2;
  endfunction

  // Update filter and entry; slots behind the block end take no part in the compare
  function automatic logic ref_send(input sq_pred_update_t upd);
    logic differ;
    logic pred_in;
    logic pd_in;
    differ = 1'b0;
    for (int slot = 0; slot < 2; slot++) begin
      pred_in = upd.pred_slots[slot].valid && upd.pred_slots[slot].offset <= upd.end_offset;
      pd_in   = upd.pd.cfi[slot].valid && upd.pd.cfi[slot].offset <= upd.end_offset;
      if (pd_in) begin
        if (!pred_in || upd.pred_slots[slot].offset != upd.pd.cfi[slot].offset ||
            upd.pred_slots[slot].kind != upd.pd.cfi[slot].kind) begin
          differ = 1'b1;
        end
      end else if (pred_in) begin
        differ = 1'b1;
      end
    end
    return upd.valid && (upd.pd.cfi[0].valid || upd.pd.cfi[1].valid) &&
        (!upd.meta.btb.hit || upd.mispredict || differ);
  endfunction

  function automatic sq_btb_entry_t ref_entry(input sq_pred_update_t upd);
    sq_btb_entry_t entry;
    logic indirect;
    entry = '0;
    entry.tag = ref_tag(upd.pc);
    entry.cut = upd.pd.third;
    for (int slot = 0; slot < 2; slot++) begin
      if (upd.pd.cfi[slot].valid) begin
        entry.slots[slot].valid = 1'b1;
        entry.slots[slot].offset = upd.pd.cfi[slot].offset;
        entry.slots[slot].kind = upd.pd.cfi[slot].kind;
        indirect = upd.pd.cfi[slot].kind inside {SqCfiRet, SqCfiInd, SqCfiIndCall, SqCfiRetCall};
        if (indirect && upd.taken && upd.end_offset == upd.pd.cfi[slot].offset) begin
          entry.slots[slot].target = sq_target_compress(upd.pc, upd.target);
        end else begin
          entry.slots[slot].target.lo = upd.pd.cfi[slot].target_lo;
          entry.slots[slot].target.carry = upd.pd.cfi[slot].carry;
        end
      end
    end
    return entry;
  endfunction

  // Stimulus
  sq_vaddr_t   upper_pool[4];
  int unsigned set_span;

  function automatic sq_vaddr_t random_pc(input int bank);
    sq_vaddr_t   pc;
    int unsigned set;
    pc  = upper_pool[$urandom_range(3)];
    set = $urandom_range(set_span - 1);
    if (bank >= 0) set = (set & ~(Banks - 1)) | unsigned'(bank);
    pc[PacketBits+:SetBits] = SetBits'(set);
    pc[PacketBits-1:0] = PacketBits'({$urandom_range(Halfwords - 1), 1'b0});
    return pc;
  endfunction

  function automatic sq_pred_update_t random_update(input int bank, input logic force_send);
    sq_pred_update_t upd;
    int unsigned start;
    int unsigned cfis;
    int unsigned offset;
    logic hit;
    logic [1:0] way;
    sq_btb_entry_t entry;
    upd = '0;
    upd.valid = 1'b1;
    upd.pc = random_pc(bank);
    start = int'(upd.pc[PacketBits-1:1]);
    cfis = $urandom_range(2);
    if (force_send && cfis == 0) cfis = 1;
    offset = start;
    for (int slot = 0; slot < int'(cfis); slot++) begin
      offset = offset + $urandom_range(2);
      if (offset >= Halfwords) break;
      upd.pd.cfi[slot].valid = 1'b1;
      upd.pd.cfi[slot].offset = sq_hw_t'(offset);
      upd.pd.cfi[slot].kind = sq_cfi_e'($urandom_range(7, 1));
      upd.pd.cfi[slot].target_lo = TargetLoBits'($urandom);
      upd.pd.cfi[slot].carry = sq_carry_e'($urandom_range(2));
      offset++;
    end
    if (!upd.pd.cfi[0].valid && force_send) begin
      upd.pd.cfi[0].valid  = 1'b1;
      upd.pd.cfi[0].offset = sq_hw_t'(start);
      upd.pd.cfi[0].kind   = SqCfiBranch;
    end
    upd.pd.third = upd.pd.cfi[1].valid && ($urandom_range(3) == 0);
    upd.taken = $urandom_range(1);
    upd.end_offset = sq_hw_t'(Halfwords - 1);
    if (upd.taken && upd.pd.cfi[0].valid) begin
      upd.end_offset = upd.pd.cfi[(upd.pd.cfi[1].valid&&$urandom_range(1))?1 : 0].offset;
    end
    upd.target = {upper_pool[$urandom_range(3)][VaddrBits-1:32], 32'($urandom)};
    upd.target[0] = 1'b0;
    upd.br_taken = 2'($urandom);
    upd.mispredict = $urandom_range(4) == 0;
    ref_lookup(upd.pc, hit, way, entry);
    if ($urandom_range(1)) begin
      upd.meta.btb.hit = hit;
      upd.meta.btb.way = way;
    end else begin
      upd.meta.btb.hit = $urandom_range(1);
      upd.meta.btb.way = 2'($urandom);
    end
    for (int slot = 0; slot < 2; slot++) begin
      if ($urandom_range(2) != 0) begin
        upd.pred_slots[slot].valid  = upd.pd.cfi[slot].valid;
        upd.pred_slots[slot].offset = upd.pd.cfi[slot].offset;
        upd.pred_slots[slot].kind   = upd.pd.cfi[slot].kind;
      end else begin
        upd.pred_slots[slot] = sq_br_slot_t'($urandom);
      end
    end
    if (force_send) upd.meta.btb.hit = 1'b0;
    return upd;
  endfunction

  // Checker, in the middle of every cycle
  logic exp_read;
  logic exp_valid;
  logic exp_hit;
  logic [1:0] exp_way;
  sq_btb_entry_t exp_entry;
  logic sweep_seen;
  sq_vaddr_t exp_pc;

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      table_model.delete();
      pending.delete();
      exp_read = 1'b0;
      exp_valid = 1'b0;
      sweep_seen = 1'b0;
      sweep_cycles = 0;
      if (resp_valid || drop) fail("response or drop while in reset");
    end else begin
      logic [Banks-1:0] bank_written;

      // Response to the read of the previous cycle
      if (resp_valid !== exp_valid && exp_read) begin
        fail($sformatf("resp_valid %b, expected %b", resp_valid, exp_valid));
      end else if (!exp_read && resp_valid) begin
        fail("response without a request");
      end else if (exp_valid) begin
        checked_reads++;
        if (resp_hit) hits++;
        if (resp_hit !== exp_hit || (exp_hit && (resp_way !== exp_way || resp_entry !== exp_entry))) begin
          fail($sformatf(
               "lookup: hit %b way %0d entry %h, expected hit %b way %0d entry %h (pc %h)",
               resp_hit,
               resp_way,
               resp_entry,
               exp_hit,
               exp_way,
               exp_entry,
               exp_pc
               ));
        end
      end

      // Sweep: every way of every bank writes zero
      if (busy) begin
        sweep_cycles++;
        sweep_seen = 1'b1;
        if (sram_req != '1 || sram_we != '1) fail("sweep does not write every way");
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          for (int unsigned way = 0; way < Ways; way++) begin
            if (sram_wdata[bank][way] != '0 || sram_addr[bank][way] != RowBits'(sweep_cycles - 1)) begin
              fail("sweep writes a wrong row or data");
            end
          end
        end
      end else if (sweep_seen) begin
        sweep_seen = 1'b0;
        if (sweep_cycles != Rows) fail($sformatf("sweep took %0d cycles", sweep_cycles));
      end

      // Update reads and writes of this cycle
      bank_written = '0;
      if (!busy) begin
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          int written_way;
          written_way = -1;
          for (int unsigned way = 0; way < Ways; way++) begin
            if (sram_req[bank][way] && sram_we[bank][way]) begin
              if (written_way >= 0) fail("two ways written at once");
              written_way = int'(way);
            end
          end
          if (written_way >= 0) begin
            int unsigned set;
            exp_write_t expected;
            int found_way;
            int empty_way;
            bank_written[bank] = 1'b1;
            if (sram_req[bank] != (Ways)'(1 << written_way)) fail("write shares the bank");
            set = sram_addr[bank][written_way] * Banks + bank;
            if (!pending.exists(int'(set)) || pending[int'(set)].size() == 0) begin
              fail($sformatf("unexpected write to set %0d", set));
            end else begin
              expected  = pending[int'(set)].pop_front();
              found_way = -1;
              empty_way = -1;
              for (int unsigned way = 0; way < Ways; way++) begin
                sq_btb_entry_t stored;
                stored = model_get(set, way);
                if (found_way < 0 && stored.tag == expected.entry.tag &&
                    (stored.slots[0].valid || stored.slots[1].valid)) begin
                  found_way = int'(way);
                end
                if (empty_way < 0 && !stored.slots[0].valid && !stored.slots[1].valid) begin
                  empty_way = int'(way);
                end
              end
              if (sram_wdata[bank][written_way] !== expected.entry) begin
                fail($sformatf(
                     "set %0d written %h, expected %h",
                     set,
                     sram_wdata[bank][written_way],
                     expected.entry
                     ));
              end
              // The way that holds the tag takes the write, else the lowest empty way, else the
              // hit way
              if (found_way >= 0) begin
                if (found_way != written_way) begin
                  fail($sformatf(
                       "set %0d written in way %0d, its tag is held in way %0d",
                       set,
                       written_way,
                       found_way
                       ));
                end
                if (!expected.fixed_way || expected.way != 2'(found_way)) merged++;
              end else if (empty_way >= 0) begin
                if (empty_way != written_way) begin
                  fail($sformatf(
                       "set %0d written in way %0d, lowest empty way %0d", set, written_way, empty_way
                       ));
                end
                empty_taken++;
              end else if (expected.fixed_way && expected.way != 2'(written_way)) begin
                fail($sformatf(
                     "set %0d written in way %0d, expected way %0d", set, written_way, expected.way
                     ));
              end
              table_model[int'(set*Ways)+written_way] = sram_wdata[bank][written_way];
              landed++;
              last_land_cycle = cycle;
              land_log.push_back(cycle);
            end
          end
        end
      end

      // Read issued in this cycle
      exp_read  = req_valid;
      exp_valid = req_valid && enable && !busy;
      if (exp_valid) begin
        int unsigned pred_bank;
        pred_bank = int'(req_pc[PacketBits+:BankBits]);
        if (sram_req[pred_bank] != '1 || sram_we[pred_bank] != '0 ||
            sram_addr[pred_bank][0] != RowBits'(req_pc[PacketBits+BankBits+:RowBits])) begin
          fail("update on the bank of a prediction read");
        end
      end
      if (req_want && aged) begin
        if (bank_written == '0 && sram_req == '0) fail("prediction held with no update issued");
        held++;
        last_hold_cycle = cycle;
        hold_log.push_back(cycle);
      end
      ref_lookup(req_pc, exp_hit, exp_way, exp_entry);
      exp_pc = req_pc;

      // Update of this cycle
      if (drop && !ref_send(update)) fail("drop without an update to send");
      if (ref_send(update)) begin
        sent++;
        if (drop) begin
          dropped++;
        end else begin
          exp_write_t expected;
          if (busy) fail("update accepted during the sweep");
          expected.fixed_way = update.meta.btb.hit;
          expected.way = update.meta.btb.way;
          expected.entry = ref_entry(update);
          pending[set_of(update.pc)].push_back(expected);
        end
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

  // Read every set once at each start offset 0 and compare with the model
  task automatic read_all();
    enable = 1'b1;
    for (int unsigned set = 0; set < Cfg.BtbSets; set++) begin
      for (int unsigned upper = 0; upper < 4; upper++) begin
        req_want = 1'b1;
        req_pc = upper_pool[upper];
        req_pc[PacketBits+:SetBits] = SetBits'(set);
        req_pc[PacketBits-1:0] = '0;
        step();
      end
    end
    idle();
    step();
  endtask

  // An update behind reads of its bank holds the prediction once it has waited, for its set read
  // and, still aged, for its write two cycles later
  task automatic hold_test();
    int unsigned bank;
    int unsigned start;
    int unsigned held_before;
    sq_vaddr_t   pred_pc;
    drain();
    bank = $urandom_range(Banks - 1);
    pred_pc = random_pc(int'(bank));
    enable = 1'b1;
    req_want = 1'b1;
    req_pc = pred_pc;
    update = random_update(int'(bank), 1'b1);
    held_before = held;
    hold_log.delete();
    step();
    start  = cycle;
    update = '0;
    repeat (2 * HoldLatency + 4) step();
    idle();
    if (last_land_cycle != start + HoldLatency + 2) begin
      fail($sformatf("update waited %0d cycles behind reads of its bank", last_land_cycle - start));
    end
    if (held != held_before + 2 || hold_log.size() != 2 || hold_log[0] != start + HoldLatency ||
        hold_log[1] != last_land_cycle) begin
      fail("aged update did not hold exactly two predictions, at its read and its write");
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
    for (int unsigned i = 0; i <= Depth; i++) begin
      update = random_update(int'(bank), 1'b1);
      step();
    end
    update = '0;
    if (dropped != dropped_before + 1) begin
      fail($sformatf(
           "%0d drops for %0d updates into an empty queue of %0d",
           dropped - dropped_before,
           Depth + 1,
           Depth
           ));
    end
    repeat (2 * Depth * (HoldLatency + 1) + 4) step();
    idle();
    if (pending_total() != 0) fail("queued updates did not land behind a busy bank");
  endtask

  // A loop through consecutive packets: prediction reads packet k while the entry of packet k
  // enters the queue. The queue must write one entry per cycle with no drop and no held
  // prediction, because each read and write falls in a bank that prediction leaves free.
  task automatic stream_test(input int unsigned blocks);
    sq_vaddr_t base;
    sq_vaddr_t pc;
    sq_pred_update_t upd;
    int unsigned dropped_before;
    int unsigned held_before;
    int unsigned landed_before;
    int unsigned first;
    drain();
    base = upper_pool[$urandom_range(3)];
    base[PacketBits+:SetBits] = SetBits'($urandom);
    enable = 1'b1;
    land_log.delete();
    dropped_before = dropped;
    held_before = held;
    landed_before = landed;
    first = cycle + 1;
    for (int unsigned block = 0; block < blocks; block++) begin
      pc = base + sq_vaddr_t'(block * Cfg.FetchBytes);
      upd = random_update(-1, 1'b1);
      upd.pc = pc;
      upd.meta.btb.hit = 1'b0;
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

  // One block that missed commits several times before its first write lands, as a tight loop
  // does. Every copy must land in the way of the first, so the set holds the block once.
  task automatic repeat_test(input int unsigned copies);
    sq_pred_update_t upd;
    sq_btb_entry_t stored;
    int unsigned holders;
    int unsigned set;
    drain();
    enable = 1'b1;
    upd = random_update(-1, 1'b1);
    set = set_of(upd.pc);
    for (int unsigned copy = 0; copy < copies; copy++) begin
      req_want = $urandom_range(1);
      req_pc   = random_pc(-1);
      update   = upd;
      step();
      update = '0;
      repeat ($urandom_range(3)) step();
    end
    drain();
    holders = 0;
    for (int unsigned way = 0; way < Ways; way++) begin
      stored = model_get(set, way);
      if (stored.tag == ref_tag(upd.pc) && (stored.slots[0].valid || stored.slots[1].valid)) begin
        holders++;
      end
    end
    if (holders != 1) begin
      fail($sformatf("block written %0d times is held in %0d ways of set %0d", copies, holders, set
           ));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < 4; i++) begin
      upper_pool[i] = {$urandom, $urandom};
      upper_pool[i][PacketBits+SetBits-1:0] = '0;
    end
    set_span = 16;
    errors   = 0;
    enable   = 1'b1;
    req_pc   = '0;
    idle();

    // Sweep after power-up, with no read answered and updates dropped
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

    // Corner cases
    for (int unsigned i = 0; i < 8; i++) hold_test();
    for (int unsigned i = 0; i < 4; i++) drop_test();
    for (int unsigned i = 0; i < 4; i++) stream_test(64 + 16 * i);
    for (int unsigned i = 0; i < 16; i++) repeat_test(2 + i % 6);

    // Random traffic on few sets, then on one bank
    random_traffic(RandomCycles / 2, 60, 1'b0);
    drain();
    random_traffic(RandomCycles / 4, 90, 1'b1);
    drain();
    set_span = Cfg.BtbSets;
    random_traffic(RandomCycles / 4, 70, 1'b0);
    drain();
    read_all();

    // Reset in mid-traffic: the sweep must clear what was written
    set_span = 16;
    random_traffic(500, 70, 1'b0);
    #3;
    do_reset(2);
    wait_sweep();
    read_all();
    random_traffic(2000, 60, 1'b0);
    drain();
    read_all();

    $display(
        "tb_btb: small %0d, %0d updates sent, %0d landed (%0d merged, %0d into an empty way), %0d dropped, %0d reads checked (%0d hits), %0d held",
        Small, sent, landed, merged, empty_taken, dropped, checked_reads, hits, held);
    if (errors != 0 || landed == 0 || merged == 0 || empty_taken == 0 || hits == 0 || held == 0) begin
      $error("tb_btb FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_btb PASSED");
    $finish;
  end

endmodule
