// Unit testbench of the indirect predictor against a model of its tables
module tb_ind;
  import sq_pkg::*;

  parameter bit Small = 1'b0;
  parameter int unsigned RandomCycles = 20000;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int unsigned Tables = IndTables;
  localparam int unsigned Entries = Cfg.IndirectEntries;
  localparam int unsigned IndexBits = $clog2(Entries);
  localparam int unsigned Banks = Cfg.PredBanks;
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned RowBits = IndexBits - BankBits;
  localparam int unsigned Rows = Entries / Banks;
  localparam int unsigned TageIdxBits = $clog2(Cfg.TageRows);
  localparam int unsigned TargetBits = VaddrBits - 1;
  localparam int unsigned Depth = Cfg.UpdQueueDepth;
  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;
  localparam int unsigned TagWordBits = 1 + IndTagBits + IndCtrBits;

  typedef logic [TargetBits-1:0] target_t;

  // DUT
  logic clk;
  logic rst_n;
  logic enable;
  logic req_want;
  logic req_valid;
  logic aged;
  sq_vaddr_t req_pc;
  sq_hist_cp_t req_hist;
  logic resp_valid;
  logic resp_hit;
  sq_vaddr_t resp_target;
  sq_ind_meta_t resp_meta;
  sq_pred_update_t update;
  logic drop;
  logic busy;

  sq_ind #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .enable_i     (enable),
      .req_valid_i  (req_valid || req_killed),
      .req_kill_i   (req_killed && !req_valid),
      .req_pc_i     (req_pc),
      .req_hist_i   (req_hist),
      .resp_valid_o (resp_valid),
      .resp_hit_o   (resp_hit),
      .resp_target_o(resp_target),
      .resp_meta_o  (resp_meta),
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

  // SRAM pins, queue state and bank use of every table
  logic [Tables-1:0][Banks-1:0] tag_req;
  logic [Tables-1:0][Banks-1:0] tag_we;
  logic [Tables-1:0][Banks-1:0][RowBits-1:0] tag_addr;
  logic [Tables-1:0][Banks-1:0][TagWordBits-1:0] tag_wdata;
  logic [Tables-1:0][Banks-1:0] target_req;
  logic [Tables-1:0][Banks-1:0] target_we;
  logic [Tables-1:0][Banks-1:0][RowBits-1:0] target_addr;
  logic [Tables-1:0][Banks-1:0][TargetBits-1:0] target_wdata;
  logic [Tables-1:0][Banks-1:0] bank_update;
  logic [Tables-1:0] table_drop;
  logic [Tables-1:0][$clog2(Depth+1)-1:0] table_count;

  for (genvar t = 0; t < Tables; t++) begin : g_probe_table
    for (genvar b = 0; b < Banks; b++) begin : g_probe_bank
      assign tag_req[t][b] = dut.g_table[t].u_table.u_array.g_bank[b].g_lane[0].u_ram.req_i;
      assign tag_we[t][b] = dut.g_table[t].u_table.u_array.g_bank[b].g_lane[0].u_ram.we_i;
      assign tag_addr[t][b] = dut.g_table[t].u_table.u_array.g_bank[b].g_lane[0].u_ram.addr_i;
      assign tag_wdata[t][b] = dut.g_table[t].u_table.u_array.g_bank[b].g_lane[0].u_ram.wdata_i;
      assign target_req[t][b] = dut.g_table[t].u_table.u_array.g_bank[b].g_lane[1].u_ram.req_i;
      assign target_we[t][b] = dut.g_table[t].u_table.u_array.g_bank[b].g_lane[1].u_ram.we_i;
      assign target_addr[t][b] = dut.g_table[t].u_table.u_array.g_bank[b].g_lane[1].u_ram.addr_i;
      assign target_wdata[t][b] = dut.g_table[t].u_table.u_array.g_bank[b].g_lane[1].u_ram.wdata_i;
    end
    assign bank_update[t] = dut.g_table[t].u_table.issue_valid;
    assign table_drop[t]  = dut.g_table[t].u_table.push_drop_o;
    assign table_count[t] = dut.g_table[t].u_table.queue_count;
  end

  // Model
  typedef struct packed {
    logic valid;
    logic [IndTagBits-1:0] tag;
    logic [IndCtrBits-1:0] ctr;
    target_t target;
  } entry_t;

  // A queued write, and the update whose target slot it holds
  typedef struct packed {
    logic valid;
    logic target_write;
    logic [IndTagBits-1:0] tag;
    logic [IndCtrBits-1:0] ctr;
    target_t target;
    logic [31:0] owner;
  } exp_write_t;

  typedef exp_write_t exp_queue_t[$];

  typedef struct packed {
    logic valid;
    logic hit;
    target_t target;
    sq_ind_meta_t meta;
  } exp_resp_t;

  entry_t model[Tables][int];
  exp_queue_t pending[Tables][int];

  int unsigned cycle;
  int unsigned errors;
  int unsigned sweep_cycles;
  logic sweep_seen;
  int unsigned sweeps_checked;
  int unsigned checked_reads;
  int unsigned hits_seen;
  int unsigned writes_landed;
  int unsigned target_kept;
  int unsigned sent;
  int unsigned dropped;
  int unsigned slot_drops;
  int unsigned update_serial;
  int unsigned held;
  int unsigned hold_log[$];
  int unsigned rule_count[8];

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Hash from the specification
  function automatic logic [IndexBits-1:0] ref_index(input sq_vaddr_t pc, input sq_hist_cp_t hist,
                                                     input int unsigned t);
    logic [15:0] a_fold;
    logic [15:0] h_fold;
    int unsigned m;
    m = int'(Cfg.IndHistTable[t]);
    a_fold = sq_chunk_fold(pc[VaddrBits-1:1], IndexBits);
    h_fold = sq_chunk_fold(TargetBits'(hist.idx[m]), IndexBits);
    return IndexBits'(a_fold ^ h_fold);
  endfunction

  function automatic logic [IndTagBits-1:0] ref_tag(input sq_vaddr_t pc, input sq_hist_cp_t hist,
                                                    input int unsigned t);
    logic [15:0] a_fold;
    logic [15:0] h_fold;
    int unsigned m;
    m = int'(Cfg.IndHistTable[t]);
    a_fold = sq_chunk_fold(pc[VaddrBits-1:1] >> IndexBits, IndTagBits);
    h_fold = sq_chunk_fold(TargetBits'(hist.tag0[m]), IndTagBits);
    return IndTagBits'(a_fold ^ h_fold);
  endfunction

  function automatic entry_t get_entry(input int unsigned t, input int unsigned index);
    return model[t].exists(int'(index)) ? model[t][int'(index)] : '0;
  endfunction

  // Target slots held: updates with a target write still queued in some table
  function automatic int unsigned slots_used();
    logic owners[int];
    for (int t = 0; t < Tables; t++) begin
      foreach (pending[t][key]) begin
        foreach (pending[t][key][i]) begin
          if (pending[t][key][i].target_write) owners[int'(pending[t][key][i].owner)] = 1'b1;
        end
      end
    end
    return owners.size();
  endfunction

  function automatic int pending_total();
    int total;
    total = 0;
    for (int t = 0; t < Tables; t++) foreach (pending[t][key]) total += pending[t][key].size();
    return total;
  endfunction

  // Prediction: the longest table with a valid matching entry provides
  function automatic exp_resp_t ref_predict(input sq_vaddr_t pc, input sq_hist_cp_t hist,
                                            input logic [Tables-1:0] read);
    exp_resp_t result;
    result = '0;
    result.valid = 1'b1;
    for (int t = 0; t < Tables; t++) begin
      entry_t entry;
      if (!read[t]) continue;
      entry = get_entry(t, ref_index(pc, hist, t));
      if (entry.valid && entry.tag == ref_tag(pc, hist, t)) begin
        result.hit = 1'b1;
        result.target = entry.target;
        result.meta.provider = 2'(t + 1);
        result.meta.ctr = entry.ctr;
      end
      result.meta.free[t] = !entry.valid || entry.ctr == 0;
    end
    return result;
  endfunction

  // Update rules: provider confidence, then one allocation above the provider on a wrong target
  function automatic logic ends_indirect(input sq_pred_update_t upd);
    logic result;
    result = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (upd.pd.cfi[s].valid && upd.pd.cfi[s].offset == upd.end_offset &&
          upd.pd.cfi[s].kind inside {SqCfiInd, SqCfiIndCall}) begin
        result = 1'b1;
      end
    end
    return result && upd.valid && upd.taken;
  endfunction

  function automatic void ref_update(input sq_pred_update_t upd, output exp_write_t writes[Tables]);
    int unsigned provider;
    logic wrong;
    for (int t = 0; t < Tables; t++) begin
      writes[t] = '0;
      writes[t].tag = ref_tag(upd.pc, upd.meta.hist, t);
      writes[t].target = upd.target[VaddrBits-1:1];
    end
    if (!ends_indirect(upd)) begin
      rule_count[0]++;
      return;
    end
    provider = int'(upd.meta.ind.provider);
    wrong = upd.mispredict;
    if (provider != 0) begin
      int unsigned t;
      t = provider - 1;
      if (!wrong && upd.meta.ind.ctr == 2'd3) begin
        rule_count[1]++;
      end else if (!wrong) begin
        rule_count[2]++;
        writes[t].valid = 1'b1;
        writes[t].target_write = 1'b1;
        writes[t].ctr = upd.meta.ind.ctr + 1'b1;
      end else if (upd.meta.ind.ctr != 0) begin
        rule_count[3]++;
        writes[t].valid = 1'b1;
        writes[t].ctr   = upd.meta.ind.ctr - 1'b1;
      end else begin
        rule_count[4]++;
        writes[t].valid = 1'b1;
        writes[t].target_write = 1'b1;
        writes[t].ctr = '0;
      end
    end
    if (wrong) begin
      logic done;
      done = 1'b0;
      for (int t = int'(provider); t < Tables; t++) begin
        if (!done && upd.meta.ind.free[t]) begin
          done = 1'b1;
          rule_count[5]++;
          writes[t].valid = 1'b1;
          writes[t].target_write = 1'b1;
          writes[t].ctr = '0;
        end
      end
      if (!done) rule_count[6]++;
    end
  endfunction

  // Checker, in the middle of every cycle
  exp_resp_t exp_resp;

  always @(negedge clk) begin
    int unsigned used;
    cycle++;
    used = slots_used();
    if (!rst_n) begin
      for (int t = 0; t < Tables; t++) begin
        model[t].delete();
        pending[t].delete();
      end
      exp_resp = '0;
      sweep_seen = 1'b0;
      sweep_cycles = 0;
      if (resp_valid || drop) fail("response or drop while in reset");
    end else begin
      // Response to the read of the previous cycle
      if (resp_valid !== exp_resp.valid) begin
        fail($sformatf("resp_valid %b, expected %b", resp_valid, exp_resp.valid));
      end else if (resp_hit !== exp_resp.hit || resp_meta !== exp_resp.meta ||
                   (exp_resp.hit && resp_target !== {exp_resp.target, 1'b0})) begin
        fail($sformatf(
             "response hit %b target %h meta %p, expected hit %b target %h meta %p",
             resp_hit,
             resp_target,
             resp_meta,
             exp_resp.hit,
             {
               exp_resp.target, 1'b0
             },
             exp_resp.meta
             ));
      end else if (exp_resp.valid) begin
        checked_reads++;
        if (resp_hit) hits_seen++;
      end

      // Sweep: every bank of every table writes zero to the same row
      if (busy) begin
        sweep_cycles++;
        sweep_seen = 1'b1;
        for (int t = 0; t < Tables; t++) begin
          for (int b = 0; b < Banks; b++) begin
            if (!tag_req[t][b] || !tag_we[t][b] || !target_req[t][b] || !target_we[t][b] ||
                tag_wdata[t][b] != '0 || target_wdata[t][b] != '0 ||
                tag_addr[t][b] != RowBits'(sweep_cycles - 1) ||
                target_addr[t][b] != RowBits'(sweep_cycles - 1)) begin
              fail($sformatf("sweep write of table %0d bank %0d wrong", t, b));
            end
          end
        end
      end else if (sweep_seen) begin
        sweep_seen = 1'b0;
        sweeps_checked++;
        if (sweep_cycles != Rows) fail($sformatf("sweep took %0d cycles", sweep_cycles));
      end

      // Update writes of this cycle land in the model
      if (!busy) begin
        for (int t = 0; t < Tables; t++) begin
          for (int b = 0; b < Banks; b++) begin
            if (target_req[t][b] && target_we[t][b] && !(tag_req[t][b] && tag_we[t][b])) begin
              fail("target written without its tag word");
            end
            if (tag_req[t][b] && tag_we[t][b]) begin
              int unsigned index;
              exp_write_t expected;
              entry_t entry;
              index = tag_addr[t][b] * Banks + b;
              if (!pending[t].exists(int'(index)) || pending[t][int'(index)].size() == 0) begin
                fail($sformatf("unexpected write to table %0d entry %0d", t, index));
                continue;
              end
              expected = pending[t][int'(index)].pop_front();
              entry = get_entry(t, index);
              entry.valid = 1'b1;
              entry.tag = expected.tag;
              entry.ctr = expected.ctr;
              if (tag_wdata[t][b] !== {1'b1, expected.tag, expected.ctr}) begin
                fail($sformatf(
                     "table %0d entry %0d tag word %h, expected %h",
                     t,
                     index,
                     tag_wdata[t][b],
                     {
                       1'b1, expected.tag, expected.ctr
                     }
                     ));
              end
              if (expected.target_write) begin
                entry.target = expected.target;
                if (!target_req[t][b] || !target_we[t][b] || target_addr[t][b] != tag_addr[t][b] ||
                    target_wdata[t][b] !== expected.target) begin
                  fail($sformatf("table %0d entry %0d target not written as expected", t, index));
                end
              end else if (target_req[t][b]) begin
                fail($sformatf("table %0d entry %0d target touched by a counter write", t, index));
              end else begin
                target_kept++;
              end
              model[t][int'(index)] = entry;
              writes_landed++;
            end
          end
        end
      end

      // Read issued in this cycle: every table reads, and an aged update holds the read instead
      begin
        logic go;
        logic [Tables-1:0] read;
        go = req_valid && enable && !busy;
        if (req_want && aged) begin
          held++;
          hold_log.push_back(cycle);
        end
        for (int t = 0; t < Tables; t++) begin
          read[t] = go;
          if (go && bank_update[t][ref_index(req_pc, req_hist, t)%Banks]) begin
            fail($sformatf("update on the bank of table %0d under a prediction read", t));
          end
        end
        exp_resp = go ? ref_predict(req_pc, req_hist, read) : '0;
      end

      // Update of this cycle
      if (update.valid) begin
        exp_write_t writes[Tables];
        logic slot_needed;
        logic slot_drop;
        ref_update(update, writes);
        update_serial++;
        slot_needed = 1'b0;
        for (int t = 0; t < Tables; t++) begin
          writes[t].owner = update_serial;
          if (writes[t].valid && writes[t].target_write) slot_needed = 1'b1;
        end
        // Every target slot held: the writes that need one are dropped before their queues
        slot_drop = !busy && slot_needed && used == Depth;
        if (slot_drop) slot_drops++;
        for (int t = 0; t < Tables; t++) begin
          if (!writes[t].valid) begin
            if (table_drop[t]) fail($sformatf("table %0d drop of an update it does not take", t));
            continue;
          end
          sent++;
          if (slot_drop && writes[t].target_write) begin
            dropped++;
            if (table_drop[t]) fail($sformatf("table %0d queue saw a write without a slot", t));
          end else if (table_drop[t]) begin
            dropped++;
            if (!busy && table_count[t] != $bits(table_count[t])'(Depth)) begin
              fail($sformatf("table %0d dropped with %0d queued", t, table_count[t]));
            end
          end else begin
            if (busy) fail("update accepted during the sweep");
            pending[t][ref_index(update.pc, update.meta.hist, t)].push_back(writes[t]);
          end
        end
        if (drop !== (|table_drop || slot_drop)) begin
          fail($sformatf("drop_o %b, expected %b", drop, |table_drop || slot_drop));
        end
      end else if (drop) begin
        fail("drop without an update");
      end
    end
  end

  // Stimulus
  sq_vaddr_t   pc_pool  [8];
  sq_hist_cp_t hist_pool[8];

  function automatic sq_hist_cp_t random_hist();
    sq_hist_cp_t hist;
    hist = '0;
    hist.ptr = GhistPtrBits'($urandom);
    for (int m = 0; m < Cfg.TageTables; m++) begin
      hist.idx[m]  = MaxTageIdxBits'($urandom_range((1 << TageIdxBits) - 1));
      hist.tag0[m] = TageTagBits'($urandom);
      hist.tag1[m] = (TageTagBits - 1)'($urandom);
    end
    return hist;
  endfunction

  function automatic sq_vaddr_t random_pc();
    return {$urandom, $urandom} & ~sq_vaddr_t'(1);
  endfunction

  function automatic void new_pools();
    for (int i = 0; i < 8; i++) begin
      pc_pool[i]   = random_pc();
      hist_pool[i] = random_hist();
    end
  endfunction

  // A committed block that ends in a CFI of the given kind at a random slot
  function automatic sq_pred_update_t make_update(input sq_vaddr_t pc, input sq_hist_cp_t hist,
                                                  input sq_cfi_e kind, input sq_vaddr_t target,
                                                  input logic mispredict, input sq_ind_meta_t meta);
    sq_pred_update_t upd;
    int unsigned slot;
    int unsigned offset;
    upd = '0;
    upd.valid = 1'b1;
    upd.pc = pc;
    offset = $urandom_range(Halfwords - 1, int'(pc[$clog2(Cfg.FetchBytes)-1:1]));
    slot = $urandom_range(1);
    upd.pd.cfi[slot].valid = 1'b1;
    upd.pd.cfi[slot].offset = sq_hw_t'(offset);
    upd.pd.cfi[slot].kind = kind;
    upd.pd.cfi[1-slot].valid = $urandom_range(1);
    upd.pd.cfi[1-slot].offset = sq_hw_t'(offset ^ 1);
    upd.pd.cfi[1-slot].kind = sq_cfi_e'($urandom_range(7));
    upd.pd.third = $urandom_range(1);
    upd.taken = 1'b1;
    upd.end_offset = sq_hw_t'(offset);
    upd.target = target;
    upd.br_taken = 2'($urandom);
    upd.mispredict = mispredict;
    upd.meta.ind = meta;
    upd.meta.hist = hist;
    upd.meta.btb = 3'($urandom);
    return upd;
  endfunction

  // Updates with random metadata, to reach every rule
  function automatic sq_pred_update_t random_update();
    sq_pred_update_t upd;
    sq_ind_meta_t meta;
    int unsigned pick;
    sq_cfi_e kind;
    meta.provider = 2'($urandom_range(3));
    meta.ctr = 2'($urandom);
    meta.free = 3'($urandom);
    pick = $urandom_range(9);
    kind = (pick < 4) ? SqCfiInd : (pick < 7) ? SqCfiIndCall : sq_cfi_e'($urandom_range(7));
    upd = make_update(
        pc_pool[$urandom_range(
            7
        )],
        hist_pool[$urandom_range(
            7
        )],
        kind,
        random_pc(),
        $urandom_range(
            1
        ),
        meta
    );
    // Blocks that end elsewhere, or fall through, train nothing
    if ($urandom_range(9) == 0) upd.taken = 1'b0;
    if ($urandom_range(9) == 0) upd.end_offset = upd.end_offset + 1'b1;
    return upd;
  endfunction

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

  task automatic wait_sweep();
    idle();
    step();
    while (busy) step();
    step();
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

  task automatic random_traffic(input int unsigned cycles, input int unsigned update_pct);
    for (int unsigned i = 0; i < cycles; i++) begin
      req_want = $urandom_range(99) < 85;
      req_pc   = ($urandom_range(3) == 0) ? random_pc() : pc_pool[$urandom_range(7)];
      req_hist = ($urandom_range(3) == 0) ? random_hist() : hist_pool[$urandom_range(7)];
      enable   = $urandom_range(99) != 0;
      update   = ($urandom_range(99) < update_pct) ? random_update() : '0;
      step();
    end
  endtask

  // Closed loop: predict a block, then commit it with its own metadata and the real target of
  // its context, as the FTQ would
  typedef struct {
    sq_vaddr_t pc;
    sq_hist_cp_t hist;
    sq_cfi_e kind;
    sq_vaddr_t target;
    logic mispredict;
    sq_ind_meta_t meta;
  } block_t;

  block_t in_flight[$];
  sq_vaddr_t context_target[int];
  int unsigned correct;
  int unsigned predicted;

  function automatic sq_vaddr_t real_target(input int unsigned pc_pick,
                                            input int unsigned hist_pick);
    int key;
    key = int'(pc_pick * 8 + hist_pick);
    if (!context_target.exists(key) || $urandom_range(19) == 0) context_target[key] = random_pc();
    return context_target[key];
  endfunction

  task automatic closed_loop(input int unsigned blocks, input sq_vaddr_t btb_target);
    int unsigned issued;
    issued = 0;
    while (issued < blocks || in_flight.size() != 0) begin
      block_t blk;
      logic   sent_req;
      sent_req = 1'b0;
      update   = '0;
      enable   = 1'b1;
      req_want = 1'b0;
      if (issued < blocks && $urandom_range(3) != 0) begin
        int unsigned pc_pick;
        int unsigned hist_pick;
        pc_pick = $urandom_range(7);
        hist_pick = $urandom_range(7);
        blk.pc = pc_pool[pc_pick];
        blk.hist = hist_pool[hist_pick];
        blk.kind = ($urandom_range(1) != 0) ? SqCfiInd : SqCfiIndCall;
        blk.target = real_target(pc_pick, hist_pick);
        req_want = 1'b1;
        req_pc = blk.pc;
        req_hist = blk.hist;
        sent_req = 1'b1;
        issued++;
      end
      if (in_flight.size() > 4 || (issued >= blocks && in_flight.size() != 0)) begin
        block_t old;
        old = in_flight.pop_front();
        update = make_update(old.pc, old.hist, old.kind, old.target, old.mispredict, old.meta);
      end
      step();
      if (sent_req) begin
        // S1 response of the block
        sq_vaddr_t guess;
        #2;
        guess = resp_hit ? resp_target : btb_target;
        blk.meta = resp_meta;
        blk.mispredict = guess != blk.target;
        predicted++;
        if (!blk.mispredict) correct++;
        in_flight.push_back(blk);
      end
    end
    update = '0;
  endtask

  // Full queue: a stream of counter writes, which need no target slot, to one bank of one table
  // while prediction reads that bank
  task automatic full_queue(input int unsigned t);
    sq_ind_meta_t meta;
    sq_vaddr_t pc;
    sq_hist_cp_t hist;
    int unsigned drops_before;
    int unsigned slot_drops_before;
    int unsigned held_before;
    int unsigned bank;
    int unsigned start;
    drops_before = dropped;
    slot_drops_before = slot_drops;
    held_before = held;
    hold_log.delete();
    pc = pc_pool[0];
    hist = hist_pool[0];
    bank = ref_index(pc, hist, t) % Banks;
    meta = '0;
    meta.provider = 2'(t + 1);
    meta.ctr = 2'd2;
    enable = 1'b1;
    start = cycle + 1;
    for (int i = 0; i < Cfg.UpdMaxWait + 2 * Depth + 2; i++) begin
      req_want = 1'b1;
      req_pc   = pc;
      req_hist = hist;
      update   = (i < 2 * Depth) ? make_update(pc, hist, SqCfiInd, random_pc(), 1'b1, meta) : '0;
      step();
    end
    idle();
    if (dropped - drops_before != Depth || slot_drops != slot_drops_before) begin
      fail($sformatf("full queue dropped %0d updates, expected %0d", dropped - drops_before, Depth
           ));
    end
    // Each queued write waits UpdMaxWait cycles after its push, then holds the prediction a cycle
    if (held - held_before != Depth || hold_log.size() == 0 ||
        hold_log[0] - start != Cfg.UpdMaxWait + 1) begin
      fail($sformatf(
           "table %0d bank %0d: held %0d reads, first %0d cycles after the first push",
           t,
           bank,
           held - held_before,
           hold_log.size() ? int'(hold_log[0] - start) : -1
           ));
    end
    drain();
  endtask

  // Target slots run out before any table queue is full
  task automatic slot_pressure();
    sq_ind_meta_t meta;
    int unsigned  slot_drops_before;
    int unsigned  count_seen;
    slot_drops_before = slot_drops;
    meta = '0;
    enable = 1'b1;
    for (int i = 0; i < Depth + 1; i++) begin
      meta.provider = 2'(i % Tables + 1);
      meta.ctr = 2'd1;
      req_want = 1'b1;
      req_pc = pc_pool[1];
      req_hist = hist_pool[1];
      update = make_update(pc_pool[1], hist_pool[1], SqCfiInd, random_pc(), 1'b0, meta);
      count_seen = table_count[i%Tables];
      step();
    end
    idle();
    if (slot_drops - slot_drops_before != 1 || count_seen >= Depth) begin
      fail($sformatf(
           "slot pressure: %0d drops without a slot, %0d queued in the table",
           slot_drops - slot_drops_before,
           count_seen
           ));
    end
    drain();
  endtask

  // One block at a time: predict, take the target (the BTB's on a miss), commit, drain
  task automatic serial_block(input sq_vaddr_t pc, input sq_hist_cp_t hist, input sq_cfi_e kind,
                              input sq_vaddr_t actual, input sq_vaddr_t btb_target,
                              output logic right);
    sq_ind_meta_t meta;
    sq_vaddr_t guess;
    enable   = 1'b1;
    update   = '0;
    req_want = 1'b1;
    req_pc   = pc;
    req_hist = hist;
    step();
    req_want = 1'b0;
    #2;
    guess  = resp_hit ? resp_target : btb_target;
    meta   = resp_meta;
    right  = guess == actual;
    update = make_update(pc, hist, kind, actual, !right, meta);
    step();
    update = '0;
    drain();
  endtask

  // Bytecode interpreter: one dispatch jalr whose target follows the program position, which the
  // history before the dispatch block tells apart. After one pass of allocations every later pass
  // must be predicted in full.
  localparam int unsigned ProgramOps = 16;
  localparam int unsigned Handlers = 5;

  sq_vaddr_t dispatch_pc;
  sq_vaddr_t dispatch_btb_target;
  sq_hist_cp_t op_hist[ProgramOps];
  sq_vaddr_t op_target[ProgramOps];

  task automatic interpreter(input int unsigned passes);
    sq_vaddr_t handler[Handlers];
    int unsigned used_index[int];
    int unsigned wrong_per_pass[$];
    dispatch_pc = random_pc();
    for (int h = 0; h < Handlers; h++) handler[h] = random_pc();
    dispatch_btb_target = handler[0];
    // Positions need their own entry in the shortest table
    for (int op = 0; op < ProgramOps; op++) begin
      do begin
        op_hist[op] = random_hist();
      end while (used_index.exists(
          int'(ref_index(dispatch_pc, op_hist[op], 0))
      ));
      used_index[int'(ref_index(dispatch_pc, op_hist[op], 0))] = 1;
      op_target[op] = handler[$urandom_range(Handlers-1)];
    end
    for (int pass = 0; pass < passes; pass++) begin
      int unsigned wrong;
      wrong = 0;
      for (int op = 0; op < ProgramOps; op++) begin
        logic right;
        serial_block(dispatch_pc, op_hist[op], (op % 3 == 0) ? SqCfiIndCall : SqCfiInd,
                     op_target[op], dispatch_btb_target, right);
        if (!right) wrong++;
      end
      wrong_per_pass.push_back(wrong);
    end
    $display("interpreter: wrong targets per pass %p", wrong_per_pass);
    for (int pass = 1; pass < passes; pass++) begin
      if (wrong_per_pass[pass] != 0) begin
        fail($sformatf("interpreter pass %0d has %0d wrong targets", pass, wrong_per_pass[pass]));
      end
    end
  endtask

  // A call site whose target changes for good: the confident entry is lowered, not replaced, and
  // the new target is allocated in the next table, which provides from the following call on
  task automatic target_change();
    sq_vaddr_t   pc;
    sq_hist_cp_t hist;
    sq_vaddr_t   old_target;
    sq_vaddr_t   new_target;
    int unsigned wrong_before;
    int unsigned wrong_after;
    // A block whose entries are free in every table
    do begin
      pc   = random_pc();
      hist = random_hist();
    end while (get_entry(
        0, ref_index(pc, hist, 0)
    ).valid || get_entry(
        1, ref_index(pc, hist, 1)
    ).valid || get_entry(
        2, ref_index(pc, hist, 2)
    ).valid);
    old_target   = random_pc();
    new_target   = random_pc();
    wrong_before = 0;
    wrong_after  = 0;
    for (int i = 0; i < 6; i++) begin
      logic right;
      serial_block(pc, hist, SqCfiIndCall, old_target, '0, right);
      if (!right) wrong_before++;
    end
    for (int i = 0; i < 6; i++) begin
      logic right;
      serial_block(pc, hist, SqCfiIndCall, new_target, '0, right);
      if (!right) wrong_after++;
    end
    if (wrong_before != 1 || wrong_after != 1) begin
      fail($sformatf(
           "target change: %0d wrong before, %0d after, expected 1 and 1", wrong_before, wrong_after
           ));
    end
    if (get_entry(
            0, ref_index(pc, hist, 0)
        ).ctr != 2'd2 || get_entry(
            1, ref_index(pc, hist, 1)
        ).ctr != 2'd3) begin
      fail("target change left the wrong counters");
    end
  endtask

  // Returns, calls and jumps around the dispatch loop: none of them trains the indirect tables,
  // also when a jalr sits behind the taken end, and the trained dispatch still predicts
  task automatic return_heavy(input int unsigned blocks);
    int unsigned writes_before;
    int unsigned wrong;
    writes_before = writes_landed;
    for (int i = 0; i < blocks; i++) begin
      sq_pred_update_t upd;
      sq_ind_meta_t meta;
      sq_cfi_e kind;
      int unsigned pick;
      pick = $urandom_range(9);
      kind = (pick < 4) ? SqCfiRet : (pick < 6) ? SqCfiRetCall : (pick < 8) ? SqCfiCall :
          (pick < 9) ? SqCfiJump : SqCfiBranch;
      meta.provider = 2'($urandom_range(3));
      meta.ctr = 2'($urandom);
      meta.free = 3'($urandom);
      enable = 1'b1;
      req_want = 1'b1;
      req_pc = ($urandom_range(1) != 0) ? dispatch_pc : random_pc();
      req_hist = op_hist[$urandom_range(ProgramOps-1)];
      upd = make_update(random_pc(), random_hist(), kind, random_pc(), $urandom_range(1), meta);
      // A jalr in the summary behind the taken end
      if ($urandom_range(1) != 0 && upd.end_offset != sq_hw_t'(Halfwords - 1)) begin
        int unsigned other;
        other = upd.pd.cfi[0].offset == upd.end_offset ? 1 : 0;
        upd.pd.cfi[other].valid = 1'b1;
        upd.pd.cfi[other].offset = upd.end_offset + 1'b1;
        upd.pd.cfi[other].kind = ($urandom_range(1) != 0) ? SqCfiInd : SqCfiIndCall;
      end
      update = upd;
      step();
    end
    drain();
    if (writes_landed != writes_before || pending_total() != 0) begin
      fail("a block that does not end in an indirect jump wrote the tables");
    end
    wrong = 0;
    for (int op = 0; op < ProgramOps; op++) begin
      logic right;
      serial_block(dispatch_pc, op_hist[op], SqCfiInd, op_target[op], dispatch_btb_target, right);
      if (!right) wrong++;
    end
    if (wrong != 0) fail($sformatf("dispatch lost %0d targets after the return-heavy run", wrong));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    enable = 1'b1;
    req_pc = '0;
    req_hist = '0;
    new_pools();

    // Access in the first cycle after reset: the sweep answers no read and drops updates
    do_reset(3);
    req_want = 1'b1;
    req_pc = pc_pool[0];
    req_hist = hist_pool[0];
    update = make_update(
        pc_pool[0],
        hist_pool[0],
        SqCfiInd,
        random_pc(),
        1'b1,
        '{provider: 2'd0, ctr: 2'd0, free: 3'b111}
    );
    step();
    if (dropped != 1 || writes_landed != 0) fail("first update after reset was not dropped");
    wait_sweep();
    if (sweeps_checked != 1) fail("no complete sweep after reset");

    // Directed programs on clean tables
    interpreter(4);
    target_change();
    return_heavy(500);

    // Learning on the predictions' own metadata
    closed_loop(2000, random_pc());
    drain();
    $display("closed loop: %0d of %0d targets right", correct, predicted);
    if (correct * 2 < predicted) fail("closed loop predicts fewer than half of the targets");

    // Every rule, with random metadata and random reads
    random_traffic(RandomCycles, 60);
    drain();

    // Full queue and aged holds, per table, and the shared target slots
    for (int t = 0; t < Tables; t++) full_queue(t);
    slot_pressure();

    // Reset in mid-traffic, with writes still queued
    new_pools();
    random_traffic(500, 90);
    #3;
    rst_n = 1'b0;
    #1;
    if (resp_valid || busy !== 1'b1) fail("asynchronous reset did not clear the response");
    step();
    do_reset(2);
    random_traffic(40, 50);
    wait_sweep();
    if (sweeps_checked != 2) fail("no complete sweep after the second reset");
    closed_loop(1000, random_pc());
    drain();

    $display(
        "reads %0d, hits %0d, writes %0d (targets kept %0d), sent %0d, dropped %0d (%0d without a slot), held %0d",
        checked_reads, hits_seen, writes_landed, target_kept, sent, dropped, slot_drops, held);
    $display(
        "rules: none %0d, settled %0d, raise %0d, lower %0d, replace %0d, allocate %0d, full %0d",
        rule_count[0], rule_count[1], rule_count[2], rule_count[3], rule_count[4], rule_count[5],
        rule_count[6]);
    for (int r = 0; r < 7; r++) begin
      if (rule_count[r] == 0) fail($sformatf("update rule %0d never exercised", r));
    end
    if (hits_seen == 0 || target_kept == 0 || held == 0 || slot_drops == 0) begin
      fail("coverage hole");
    end
    if (errors != 0) $fatal(1, "tb_ind: %0d errors", errors);
    $display("tb_ind: PASS");
    $finish;
  end

endmodule
