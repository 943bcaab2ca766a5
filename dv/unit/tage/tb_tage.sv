// Unit testbench of the TAGE tables against a model of their rows, use-alternate counter and aging
module tb_tage;
  import sq_pkg::*;

  parameter bit Small = 1'b0;
  parameter int unsigned RandomCycles = 24000;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int unsigned Tables = Cfg.TageTables;
  localparam int unsigned Halfwords = Cfg.FetchBytes / 2;
  localparam int unsigned Banks = Cfg.PredBanks;
  localparam int unsigned IndexBits = $clog2(Cfg.TageRows);
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned RowBits = IndexBits - BankBits;
  localparam int unsigned Rows = Cfg.TageRows / Banks;
  localparam int unsigned Depth = Cfg.UpdQueueDepth;
  localparam int unsigned MaxWait = Cfg.UpdMaxWait;
  localparam int unsigned AgePeriod = 1 << TageAgeBits;
  localparam int unsigned PcPool = 16;
  localparam int unsigned HistPool = 8;

  typedef struct packed {
    logic [TageTagBits-1:0] tag;
    logic signed [TageCtrBits-1:0] ctr;
    logic useful;
  } slot_t;

  typedef slot_t [1:0] row_t;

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
  logic [1:0] base_taken;
  logic [1:0] resp_taken;
  sq_tage_meta_t resp_meta;
  sq_pred_update_t update;
  logic drop;
  logic busy;

  sq_tage #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .enable_i    (enable),
      .req_valid_i (req_valid || req_killed),
      .req_kill_i  (req_killed && !req_valid),
      .req_pc_i    (req_pc),
      .req_hist_i  (req_hist),
      .resp_valid_o(resp_valid),
      .base_taken_i(base_taken),
      .resp_taken_o(resp_taken),
      .resp_meta_o (resp_meta),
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

  // Probes: SRAM pins, update-queue issue and occupancy, drops and the aging walk of every table
  logic [Tables-1:0][Banks-1:0] ram_req;
  logic [Tables-1:0][Banks-1:0] ram_we;
  logic [Tables-1:0][Banks-1:0][RowBits-1:0] ram_addr;
  row_t [Tables-1:0][Banks-1:0] ram_wdata;
  logic [Tables-1:0][Banks-1:0] bank_update;
  logic [Tables-1:0][$clog2(Depth+1)-1:0] queue_count;
  logic [Tables-1:0] table_drop;
  logic [Tables-1:0] age_push;
  logic [Tables-1:0][IndexBits-1:0] age_index;
  logic [Tables-1:0] age_busy;

  for (genvar tbl = 0; tbl < Tables; tbl++) begin : g_probe_table
    for (genvar bank = 0; bank < Banks; bank++) begin : g_probe_bank
      assign ram_req[tbl][bank] = dut.g_table[tbl].u_table.u_array.g_bank[bank].g_lane[0].u_ram.req_i;
      assign ram_we[tbl][bank] = dut.g_table[tbl].u_table.u_array.g_bank[bank].g_lane[0].u_ram.we_i;
      assign ram_addr[tbl][bank] = dut.g_table[tbl].u_table.u_array.g_bank[bank].g_lane[0].u_ram.addr_i;
      assign ram_wdata[tbl][bank] = dut.g_table[tbl].u_table.u_array.g_bank[bank].g_lane[0].u_ram.wdata_i;
      assign bank_update[tbl][bank] = dut.g_table[tbl].u_table.issue_valid[bank];
    end
    assign queue_count[tbl] = dut.g_table[tbl].u_table.queue_count;
    assign table_drop[tbl] = dut.g_table[tbl].u_table.upd_valid_i &&
        dut.g_table[tbl].u_table.push_drop;
    assign age_push[tbl] = dut.g_table[tbl].u_table.age_push;
    assign age_index[tbl] = dut.g_table[tbl].u_table.age_index_q;
    assign age_busy[tbl] = dut.g_table[tbl].u_table.age_active_q;
  end

  // Model state
  typedef enum int {
    ActNone,
    ActTrain,
    ActAlloc,
    ActClear
  } action_e;

  typedef enum int {
    UsefulKeep,
    UsefulSet,
    UsefulClear
  } useful_op_e;

  typedef struct {
    logic [TageTagBits-1:0] tag;
    action_e act[2];
    useful_op_e useful_op[2];
    logic taken[2];
  } change_t;

  typedef change_t change_queue_t[$];

  typedef struct {
    logic answered;
    logic [1:0] hit;
    logic signed [TageCtrBits-1:0] ctr[2];
    logic [1:0] useful;
  } answer_t;

  typedef struct {
    sq_vaddr_t pc;
    sq_hist_cp_t hist;
    sq_tage_meta_t meta;
  } block_t;

  row_t model_row[Tables][Cfg.TageRows];
  change_queue_t pending[int];
  logic signed [3:0] model_use_alt;
  int unsigned model_age_count;
  logic age_visited[Tables][Cfg.TageRows];
  int unsigned age_pushes[Tables];
  logic age_expect_start;
  logic age_walk_seen;

  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checked_resp;
  int unsigned resp_hits[Tables];
  int unsigned used_alt_seen;
  int unsigned held;
  int unsigned hold_log[$];
  int unsigned land_log[$];
  int unsigned drop_log[$];
  int unsigned landed;
  int unsigned trains_landed;
  int unsigned trains_matched;
  int unsigned allocs_landed;
  int unsigned allocs_blocked;
  int unsigned clears_landed;
  int unsigned dropped;
  int unsigned age_walks;
  int unsigned use_alt_moves;
  string hits_text;
  int unsigned sweep_cycles;
  logic sweep_seen;

  block_t recent[$];
  sq_vaddr_t pc_pool[PcPool];
  sq_hist_cp_t hist_pool[HistPool];

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Hashes of the specification
  function automatic int unsigned model_index(input int unsigned tbl, input sq_vaddr_t pc,
                                              input sq_hist_cp_t hist);
    logic [IndexBits-1:0] fold;
    fold = '0;
    for (int unsigned pos = 1; pos < VaddrBits; pos++) begin
      fold[(pos-1)%IndexBits] ^= pc[pos];
    end
    return int'(fold ^ hist.idx[tbl][IndexBits-1:0]);
  endfunction

  function automatic logic [TageTagBits-1:0] pc_tag_fold(input sq_vaddr_t pc);
    logic [TageTagBits-1:0] fold;
    fold = '0;
    for (int unsigned pos = 1 + IndexBits; pos < VaddrBits; pos++) begin
      fold[(pos-1-IndexBits)%TageTagBits] ^= pc[pos];
    end
    return fold;
  endfunction

  function automatic logic [IndexBits-1:0] pc_index_fold(input sq_vaddr_t pc);
    sq_hist_cp_t zero;
    zero = '0;
    return IndexBits'(model_index(0, pc, zero));
  endfunction

  function automatic logic [TageTagBits-1:0] model_tag(input int unsigned tbl, input sq_vaddr_t pc,
                                                       input sq_hist_cp_t hist);
    return pc_tag_fold(pc) ^ hist.tag0[tbl] ^ {hist.tag1[tbl], 1'b0};
  endfunction

  function automatic int key_of(input int unsigned tbl, input int unsigned index);
    return int'(tbl * Cfg.TageRows + index);
  endfunction

  function automatic int pending_total();
    int total;
    total = 0;
    foreach (pending[key]) total += pending[key].size();
    return total;
  endfunction

  // Table answers read in S0
  function automatic answer_t read_table(input int unsigned tbl, input sq_vaddr_t pc,
                                         input sq_hist_cp_t hist, input logic answered);
    answer_t result;
    row_t row;
    logic [TageTagBits-1:0] tag;
    row = model_row[tbl][model_index(tbl, pc, hist)];
    tag = model_tag(tbl, pc, hist);
    result.answered = answered;
    for (int slot = 0; slot < 2; slot++) begin
      result.hit[slot] = answered && row[slot].tag == tag;
      result.ctr[slot] = answered ? row[slot].ctr : '0;
      result.useful[slot] = answered && row[slot].useful;
    end
    return result;
  endfunction

  // Provider, alternate and final direction of one slot
  function automatic sq_tage_slot_meta_t predict_slot(input answer_t answers[Tables],
                                                      input int slot, input logic base);
    sq_tage_slot_meta_t meta;
    int provider;
    int alt;
    logic signed [TageCtrBits-1:0] ctr;
    meta = '0;
    provider = -1;
    alt = -1;
    for (int tbl = Tables - 1; tbl >= 0; tbl--) begin
      if (answers[tbl].hit[slot]) begin
        if (provider < 0) provider = tbl;
        else if (alt < 0) alt = tbl;
      end
    end
    meta.alt_taken = (alt >= 0) ? answers[alt].ctr[slot] >= 0 : base;
    if (provider >= 0) begin
      ctr = answers[provider].ctr[slot];
      meta.provider = 3'(provider + 1);
      meta.ctr = ctr;
      meta.useful = answers[provider].useful[slot];
      meta.provider_taken = ctr >= 0;
      meta.used_alt = (ctr == 0 || ctr == -1) && !meta.useful && model_use_alt >= 0;
      meta.taken = meta.used_alt ? meta.alt_taken : meta.provider_taken;
    end else begin
      meta.provider_taken = base;
      meta.taken = base;
    end
    for (int tbl = 0; tbl < Tables; tbl++) begin
      meta.free[tbl] = answers[tbl].answered && !answers[tbl].useful[slot];
    end
    return meta;
  endfunction

  // Row changes of one committed block, per table; returns whether the block trains TAGE
  function automatic logic block_changes(input sq_pred_update_t upd,
                                         output change_t changes[Tables],
                                         output logic [Tables-1:0] touched);
    logic trains_any;
    trains_any = 1'b0;
    touched = '0;
    for (int tbl = 0; tbl < Tables; tbl++) begin
      changes[tbl].tag = model_tag(tbl, upd.pc, upd.meta.hist);
      for (int slot = 0; slot < 2; slot++) begin
        changes[tbl].act[slot] = ActNone;
        changes[tbl].useful_op[slot] = UsefulKeep;
        changes[tbl].taken[slot] = upd.br_taken[slot];
      end
    end
    for (int slot = 0; slot < 2; slot++) begin
      sq_tage_slot_meta_t meta;
      logic outcome;
      logic has_provider;
      int provider;
      logic differ;
      logic saturated;
      logic useful_next;
      meta = upd.meta.tage[slot];
      outcome = upd.br_taken[slot];
      if (!(upd.valid && upd.pd.cfi[slot].valid && upd.pd.cfi[slot].kind == SqCfiBranch &&
            upd.pd.cfi[slot].offset <= upd.end_offset && upd.pred_slots[slot].valid &&
            upd.pred_slots[slot].offset == upd.pd.cfi[slot].offset)) begin
        continue;
      end
      trains_any = 1'b1;
      has_provider = meta.provider >= 1 && meta.provider <= Tables;
      provider = has_provider ? int'(meta.provider) - 1 : -1;
      differ = meta.provider_taken != meta.alt_taken;

      if (has_provider && (meta.ctr == 0 || meta.ctr == -1) && !meta.useful && differ) begin
        use_alt_moves++;
        if (meta.alt_taken == outcome) begin
          if (model_use_alt != 7) model_use_alt++;
        end else if (model_use_alt != -8) begin
          model_use_alt--;
        end
      end

      if (has_provider) begin
        saturated   = outcome ? meta.ctr == 3 : meta.ctr == -4;
        useful_next = differ ? meta.provider_taken == outcome : meta.useful;
        if (!saturated || useful_next != meta.useful) begin
          changes[provider].act[slot] = ActTrain;
          changes[provider].useful_op[slot] = !differ ? UsefulKeep :
              (meta.provider_taken == outcome) ? UsefulSet : UsefulClear;
          touched[provider] = 1'b1;
        end
      end

      // Allocation in every free table above the provider
      if (meta.taken != outcome && provider != int'(Tables) - 1) begin
        int allocated;
        allocated = 0;
        for (int tbl = provider + 1; tbl < Tables; tbl++) begin
          if (meta.free[tbl]) begin
            changes[tbl].act[slot] = ActAlloc;
            touched[tbl] = 1'b1;
            allocated++;
          end
        end
        if (allocated == 0) begin
          for (int tbl = provider + 1; tbl < Tables; tbl++) begin
            changes[tbl].act[slot] = ActClear;
            touched[tbl] = 1'b1;
          end
        end
      end
    end
    return trains_any;
  endfunction

  // A change applied to a row, as the read-modify-write does it
  function automatic row_t apply_change(input row_t row, input change_t change);
    row_t result;
    result = row;
    for (int slot = 0; slot < 2; slot++) begin
      case (change.act[slot])
        ActAlloc: begin
          if (row[slot].tag == change.tag) begin
            if (change.taken[slot] && row[slot].ctr != 3) result[slot].ctr = row[slot].ctr + 1;
            if (!change.taken[slot] && row[slot].ctr != -4) result[slot].ctr = row[slot].ctr - 1;
          end else if (!row[slot].useful) begin
            result[slot].tag = change.tag;
            result[slot].ctr = change.taken[slot] ? 3'sd0 : -3'sd1;
            result[slot].useful = 1'b0;
          end
        end
        ActTrain: begin
          if (row[slot].tag == change.tag) begin
            if (change.taken[slot] && row[slot].ctr != 3) result[slot].ctr = row[slot].ctr + 1;
            if (!change.taken[slot] && row[slot].ctr != -4) result[slot].ctr = row[slot].ctr - 1;
            if (change.useful_op[slot] == UsefulSet) result[slot].useful = 1'b1;
            if (change.useful_op[slot] == UsefulClear) result[slot].useful = 1'b0;
          end
        end
        ActClear: result[slot].useful = 1'b0;
        default:  ;
      endcase
    end
    return result;
  endfunction

  function automatic change_t aging_change();
    change_t change;
    change.tag = '0;
    for (int slot = 0; slot < 2; slot++) begin
      change.act[slot] = ActClear;
      change.useful_op[slot] = UsefulKeep;
      change.taken[slot] = 1'b0;
    end
    return change;
  endfunction

  task automatic model_reset();
    for (int tbl = 0; tbl < Tables; tbl++) begin
      for (int index = 0; index < Cfg.TageRows; index++) begin
        model_row[tbl][index]   = '0;
        age_visited[tbl][index] = 1'b0;
      end
      age_pushes[tbl] = 0;
    end
    pending.delete();
    model_use_alt = '0;
    model_age_count = 0;
    age_expect_start = 1'b0;
    age_walk_seen = 1'b0;
  endtask

  // Checker, in the middle of every cycle
  answer_t exp_answers[Tables];
  logic exp_resp;
  logic drop_expected;
  block_t exp_block;

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      model_reset();
      exp_resp = 1'b0;
      for (int tbl = 0; tbl < Tables; tbl++) exp_answers[tbl] = read_table(tbl, '0, '0, 1'b0);
      sweep_seen = 1'b0;
      sweep_cycles = 0;
      drop_expected = 1'b0;
      if (resp_valid || drop) fail("response or drop while in reset");
    end else begin
      // S1 response to the read of the previous cycle
      if (resp_valid !== exp_resp) begin
        fail($sformatf("resp_valid %b, expected %b", resp_valid, exp_resp));
      end else begin
        sq_tage_meta_t meta;
        logic [1:0] taken;
        for (int slot = 0; slot < 2; slot++) begin
          meta[slot]  = predict_slot(exp_answers, slot, base_taken[slot]);
          taken[slot] = meta[slot].taken;
        end
        if (resp_taken !== taken || resp_meta !== meta) begin
          fail($sformatf(
               "response taken %b meta %p, expected %b %p", resp_taken, resp_meta, taken, meta));
        end
        if (exp_resp) begin
          checked_resp++;
          for (int slot = 0; slot < 2; slot++) begin
            if (meta[slot].provider != 0) resp_hits[meta[slot].provider-1]++;
            if (meta[slot].used_alt) used_alt_seen++;
          end
          exp_block.meta = meta;
          recent.push_back(exp_block);
          if (recent.size() > 24) void'(recent.pop_front());
        end
      end

      // Reset sweep: every bank of every table writes zero rows in order
      if (busy) begin
        sweep_cycles++;
        sweep_seen = 1'b1;
        if (ram_req != '1 || ram_we != '1) fail("sweep does not write every bank");
        for (int tbl = 0; tbl < Tables; tbl++) begin
          for (int bank = 0; bank < Banks; bank++) begin
            if (ram_wdata[tbl][bank] != '0 ||
                ram_addr[tbl][bank] != RowBits'(sweep_cycles - 1)) begin
              fail($sformatf("sweep of table %0d bank %0d writes a wrong row or data", tbl, bank));
            end
          end
        end
      end else if (sweep_seen) begin
        sweep_seen = 1'b0;
        if (sweep_cycles != Rows) fail($sformatf("sweep took %0d cycles", sweep_cycles));
      end

      // Row writes of this cycle land in the model
      if (!busy) begin
        for (int tbl = 0; tbl < Tables; tbl++) begin
          for (int bank = 0; bank < Banks; bank++) begin
            if (ram_req[tbl][bank] && ram_we[tbl][bank]) begin
              int unsigned index;
              int key;
              change_t change;
              row_t expected;
              index = ram_addr[tbl][bank] * Banks + bank;
              key   = key_of(tbl, index);
              if (!pending.exists(key) || pending[key].size() == 0) begin
                fail($sformatf("unexpected write to table %0d row %0d", tbl, index));
              end else begin
                change   = pending[key].pop_front();
                expected = apply_change(model_row[tbl][index], change);
                if (ram_wdata[tbl][bank] !== expected) begin
                  fail($sformatf(
                       "table %0d row %0d written %h, expected %h (was %h)",
                       tbl,
                       index,
                       ram_wdata[tbl][bank],
                       expected,
                       model_row[tbl][index]
                       ));
                end
                for (int slot = 0; slot < 2; slot++) begin
                  if (change.act[slot] == ActTrain) begin
                    trains_landed++;
                    if (model_row[tbl][index][slot].tag == change.tag) trains_matched++;
                  end
                  if (change.act[slot] == ActAlloc) begin
                    if (model_row[tbl][index][slot].useful) allocs_blocked++;
                    else allocs_landed++;
                  end
                  if (change.act[slot] == ActClear) clears_landed++;
                end
                model_row[tbl][index] = expected;
                landed++;
                land_log.push_back(cycle);
              end
            end
          end
        end
      end

      // Aging walk: starts in the cycle after the trigger, then one row per push
      if (age_expect_start) begin
        age_expect_start = 1'b0;
        if (age_busy != '1 || age_index != '0) fail("aging walk did not start after its trigger");
        for (int tbl = 0; tbl < Tables; tbl++) begin
          for (int index = 0; index < Cfg.TageRows; index++) age_visited[tbl][index] = 1'b0;
          age_pushes[tbl] = 0;
        end
        age_walk_seen = 1'b1;
      end
      for (int tbl = 0; tbl < Tables; tbl++) begin
        if (age_push[tbl]) begin
          int unsigned index;
          index = int'(age_index[tbl]);
          if (!age_busy[tbl]) fail("aging push outside a walk");
          if (age_visited[tbl][index]) fail($sformatf("table %0d row %0d aged twice", tbl, index));
          age_visited[tbl][index] = 1'b1;
          age_pushes[tbl]++;
          pending[key_of(tbl, index)].push_back(aging_change());
          if (table_drop[tbl]) fail("aging push dropped");
        end
      end
      if (age_walk_seen && age_busy == '0) begin
        age_walk_seen = 1'b0;
        age_walks++;
        for (int tbl = 0; tbl < Tables; tbl++) begin
          if (age_pushes[tbl] != Cfg.TageRows) begin
            fail($sformatf("aging walk of table %0d pushed %0d rows", tbl, age_pushes[tbl]));
          end
        end
      end

      // Read of this cycle: every table answers, and an aged update holds the read instead
      if (req_want && aged) begin
        held++;
        hold_log.push_back(cycle);
      end
      if (resp_valid && dut.table_valid != '1) fail("prediction saw a partial read");
      exp_resp = req_valid && enable && !busy;
      if (exp_resp) begin
        for (int tbl = 0; tbl < Tables; tbl++) begin
          int unsigned bank;
          bank = model_index(tbl, req_pc, req_hist) % Banks;
          if (bank_update[tbl][bank]) begin
            fail($sformatf("update on table %0d bank %0d under a prediction read", tbl, bank));
          end
          exp_answers[tbl] = read_table(tbl, req_pc, req_hist, 1'b1);
        end
      end else begin
        for (int tbl = 0; tbl < Tables; tbl++) begin
          exp_answers[tbl] = read_table(tbl, req_pc, req_hist, 1'b0);
        end
      end
      exp_block.pc   = req_pc;
      exp_block.hist = req_hist;

      // Update of this cycle; drop_o reports the queue drops of the previous cycle
      if (drop !== drop_expected) fail("drop_o differs from the table drops of the last cycle");
      if (update.valid) begin
        change_t changes[Tables];
        logic [Tables-1:0] touched;
        logic [Tables-1:0] expect_drop;
        expect_drop = '0;
        if (block_changes(update, changes, touched)) begin
          model_age_count++;
          if (model_age_count == AgePeriod) begin
            model_age_count  = 0;
            age_expect_start = 1'b1;
          end
        end
        for (int tbl = 0; tbl < Tables; tbl++) begin
          if (table_drop[tbl]) begin
            if (!touched[tbl]) fail($sformatf("table %0d dropped a change it was not sent", tbl));
            if (!busy && queue_count[tbl] != Depth) fail("drop with room in the queue");
            expect_drop[tbl] = 1'b1;
            dropped++;
            drop_log.push_back(cycle);
          end else if (touched[tbl]) begin
            int key;
            if (busy) fail("change accepted during the sweep");
            key = key_of(tbl, model_index(tbl, update.pc, update.meta.hist));
            pending[key].push_back(changes[tbl]);
          end
        end
        drop_expected = expect_drop != '0;
      end else begin
        if (table_drop != '0) fail("drop without an update");
        drop_expected = 1'b0;
      end
    end
  end

  // Stimulus
  function automatic sq_hist_cp_t random_hist();
    sq_hist_cp_t hist;
    hist = '0;
    hist.ptr = GhistPtrBits'($urandom);
    for (int tbl = 0; tbl < Tables; tbl++) begin
      hist.idx[tbl]  = MaxTageIdxBits'($urandom & ((1 << IndexBits) - 1));
      hist.tag0[tbl] = TageTagBits'($urandom);
      hist.tag1[tbl] = (TageTagBits - 1)'($urandom);
    end
    return hist;
  endfunction

  function automatic sq_vaddr_t random_pc();
    sq_vaddr_t pc;
    pc = {$urandom, $urandom};
    pc[0] = 1'b0;
    return pc;
  endfunction

  // Outcome of a block's slot: mostly a fixed function of PC and history, so that tables learn
  function automatic logic natural_outcome(input sq_vaddr_t pc, input sq_hist_cp_t hist,
                                           input int slot);
    logic [31:0] mix;
    mix = pc[31:0] ^ pc[47:16] ^ {20'd0, hist.tag0[0]} ^ {22'd0, hist.idx[1]} ^ 32'(slot * 7919);
    if ($urandom_range(9) == 0) return 1'($urandom);
    return ^mix[7:0];
  endfunction

  function automatic sq_pred_update_t block_update(input block_t block, input logic random_meta);
    sq_pred_update_t upd;
    int unsigned start;
    int unsigned offset;
    upd = '0;
    upd.valid = 1'b1;
    upd.pc = block.pc;
    upd.meta.hist = block.hist;
    upd.meta.tage = block.meta;
    upd.meta.btb = 3'($urandom);
    upd.target = {$urandom, $urandom};
    upd.taken = $urandom_range(1);
    upd.mispredict = $urandom_range(1);
    start = int'(block.pc[$clog2(Cfg.FetchBytes)-1:1]);
    offset = start + $urandom_range(2);
    for (int slot = 0; slot < 2; slot++) begin
      if (offset >= Halfwords) offset = Halfwords - 1;
      upd.pd.cfi[slot].valid = $urandom_range(9) != 0;
      upd.pd.cfi[slot].offset = sq_hw_t'(offset);
      upd.pd.cfi[slot].kind = ($urandom_range(9) != 0) ? SqCfiBranch :
          sq_cfi_e'($urandom_range(7, 2));
      upd.pred_slots[slot].valid = $urandom_range(9) != 0;
      upd.pred_slots[slot].offset = ($urandom_range(9) != 0) ? sq_hw_t'(offset) :
          sq_hw_t'($urandom);
      upd.pred_slots[slot].kind = SqCfiBranch;
      upd.br_taken[slot] = natural_outcome(block.pc, block.hist, slot);
      offset = offset + 1 + $urandom_range(3);
    end
    upd.end_offset = ($urandom_range(5) != 0) ? sq_hw_t'(Halfwords - 1) :
        sq_hw_t'($urandom_range(Halfwords - 1, start));
    if (random_meta) begin
      for (int slot = 0; slot < 2; slot++) begin
        upd.meta.tage[slot] = '0;
        upd.meta.tage[slot].provider = 3'($urandom_range(Tables));
        upd.meta.tage[slot].ctr = 3'($urandom);
        upd.meta.tage[slot].useful = $urandom_range(1);
        upd.meta.tage[slot].provider_taken = $urandom_range(1);
        upd.meta.tage[slot].alt_taken = $urandom_range(1);
        upd.meta.tage[slot].used_alt = $urandom_range(1);
        upd.meta.tage[slot].taken = $urandom_range(1);
        upd.meta.tage[slot].free = MaxTageTables'($urandom & ((1 << Tables) - 1));
        if ($urandom_range(3) == 0) upd.meta.tage[slot].free = '0;
      end
    end
    return upd;
  endfunction

  // A block that changes exactly one table: a correct, unsaturated provider there
  function automatic sq_pred_update_t provider_update(input block_t block, input int tbl);
    sq_pred_update_t upd;
    upd = block_update(block, 1'b0);
    for (int slot = 0; slot < 2; slot++) begin
      upd.pd.cfi[slot].valid = 1'b1;
      upd.pd.cfi[slot].kind = SqCfiBranch;
      upd.pd.cfi[slot].offset = sq_hw_t'(slot);
      upd.pred_slots[slot].valid = 1'b1;
      upd.pred_slots[slot].offset = sq_hw_t'(slot);
      upd.meta.tage[slot] = '0;
      upd.meta.tage[slot].provider = 3'(tbl + 1);
      upd.meta.tage[slot].ctr = 3'sd1;
      upd.meta.tage[slot].useful = 1'b1;
      upd.meta.tage[slot].provider_taken = upd.br_taken[slot];
      upd.meta.tage[slot].alt_taken = upd.br_taken[slot];
      upd.meta.tage[slot].taken = upd.br_taken[slot];
    end
    upd.end_offset = sq_hw_t'(Halfwords - 1);
    return upd;
  endfunction

  function automatic block_t pool_block();
    block_t block;
    block.pc   = pc_pool[$urandom_range(PcPool-1)];
    block.hist = hist_pool[$urandom_range(HistPool-1)];
    block.meta = '0;
    return block;
  endfunction

  // Drivers
  task automatic idle();
    req_want = 1'b0;
    update = '0;
    base_taken = 2'($urandom);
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

  function automatic logic queues_empty();
    for (int tbl = 0; tbl < Tables; tbl++) if (queue_count[tbl] != 0) return 1'b0;
    return pending_total() == 0;
  endfunction

  task automatic drain();
    int unsigned waited;
    idle();
    waited = 0;
    while ((!queues_empty() || age_busy != '0) && waited < 20000) begin
      step();
      base_taken = 2'($urandom);
      waited++;
    end
    step();
    if (!queues_empty() || age_busy != '0) fail("changes never landed");
  endtask

  task automatic predict(input block_t block);
    req_want = 1'b1;
    req_pc   = block.pc;
    req_hist = block.hist;
  endtask

  task automatic random_traffic(input int unsigned cycles, input int unsigned update_pct);
    for (int unsigned i = 0; i < cycles; i++) begin
      block_t block;
      block = pool_block();
      if ($urandom_range(9) == 0) begin
        block.pc   = random_pc();
        block.hist = random_hist();
      end
      req_want = $urandom_range(99) < 85;
      enable = $urandom_range(49) != 0;
      req_pc = block.pc;
      req_hist = block.hist;
      base_taken = 2'($urandom);
      update = '0;
      if ($urandom_range(99) < update_pct && recent.size() > 0) begin
        update = block_update(recent[$urandom_range(recent.size()-1)], $urandom_range(4) == 0);
      end
      step();
    end
    idle();
  endtask

  // Every row of every table, with the tag of slot 0 (or 1) of each table's row
  task automatic read_all(input int slot);
    enable = 1'b1;
    for (int unsigned index = 0; index < Cfg.TageRows; index++) begin
      block_t block;
      block.pc   = pc_pool[index%PcPool];
      block.hist = '0;
      for (int tbl = 0; tbl < Tables; tbl++) begin
        block.hist.idx[tbl]  = MaxTageIdxBits'(IndexBits'(index) ^ pc_index_fold(block.pc));
        block.hist.tag0[tbl] = model_row[tbl][index][slot].tag ^ pc_tag_fold(block.pc);
      end
      predict(block);
      base_taken = 2'($urandom);
      step();
    end
    idle();
    step();
  endtask

  // A block whose row in table tbl lies in bank
  function automatic block_t block_in_bank(input int tbl, input int unsigned bank);
    block_t block;
    do begin
      block = pool_block();
      block.hist = random_hist();
    end while (model_index(
        tbl, block.pc, block.hist
    ) % Banks != bank);
    return block;
  endfunction

  // A block that allocates in table tbl alone: no provider, a wrong direction, only tbl free
  function automatic sq_pred_update_t alloc_update(input block_t block, input int tbl);
    sq_pred_update_t upd;
    upd = provider_update(block, tbl);
    for (int slot = 0; slot < 2; slot++) begin
      upd.meta.tage[slot] = '0;
      upd.meta.tage[slot].taken = !upd.br_taken[slot];
      upd.meta.tage[slot].free[tbl] = 1'b1;
    end
    return upd;
  endfunction

  // An update behind predictions of its bank waits MaxWait cycles, then holds the prediction for
  // one cycle to read and, still aged, for one more to write. The block has an entry in the table,
  // so every prediction that is made names that table as provider.
  task automatic hold_test(input int tbl);
    block_t block;
    int unsigned start;
    int unsigned bank;
    int unsigned provided;
    drain();
    bank   = $urandom_range(Banks - 1);
    block  = block_in_bank(tbl, bank);
    update = alloc_update(block, tbl);
    step();
    drain();
    enable = 1'b1;
    predict(block);
    update = provider_update(block, tbl);
    hold_log.delete();
    land_log.delete();
    provided = 0;
    step();
    start  = cycle;
    update = '0;
    repeat (2 * MaxWait + 8) begin
      base_taken = 2'($urandom);
      #3;
      // The response seen here answers the read that the checker counted last
      if (resp_valid) begin
        if (resp_meta[0].provider == 3'(tbl + 1)) provided++;
        if (resp_meta[0].provider < 3'(tbl + 1)) fail("prediction missed an allocated entry");
      end
      step();
    end
    idle();
    if (provided + 2 < 2 * MaxWait + 7)
      fail($sformatf("allocated entry provided %0d times", provided));
    if (land_log.size() != 1) fail($sformatf("aged update landed %0d times", land_log.size()));
    if (hold_log.size() != 2) begin
      fail($sformatf("%0d predictions held for one read-modify-write", hold_log.size()));
    end else if (hold_log[0] != start + MaxWait + 1 || hold_log[1] != hold_log[0] + 2 ||
                 hold_log[1] != land_log[0]) begin
      fail($sformatf(
           "holds at %0d and %0d, landing at %0d, update queued at %0d",
           hold_log[0],
           hold_log[1],
           land_log[0],
           start
           ));
    end
    drain();
  endtask

  // With the prediction on another bank the update does not wait
  task automatic free_bank_test(input int tbl);
    block_t block;
    block_t other;
    int unsigned start;
    int unsigned bank;
    drain();
    bank   = $urandom_range(Banks - 1);
    block  = block_in_bank(tbl, bank);
    other  = block_in_bank(tbl, (bank + 1) % Banks);
    enable = 1'b1;
    predict(other);
    update = provider_update(block, tbl);
    hold_log.delete();
    land_log.delete();
    step();
    start  = cycle;
    update = '0;
    repeat (6) step();
    idle();
    if (land_log.size() != 1 || land_log[0] > start + 3 || hold_log.size() != 0) begin
      fail($sformatf(
           "update on a free bank landed %0d times, %0d holds", land_log.size(), hold_log.size()));
    end
    drain();
  endtask

  // Depth changes queue behind predictions of their bank, the next one is dropped
  task automatic full_queue_test(input int tbl);
    block_t block;
    int unsigned bank;
    int unsigned dropped_before;
    drain();
    bank   = $urandom_range(Banks - 1);
    enable = 1'b1;
    predict(block_in_bank(tbl, bank));
    dropped_before = dropped;
    drop_log.delete();
    for (int unsigned i = 0; i <= Depth; i++) begin
      block  = block_in_bank(tbl, bank);
      update = provider_update(block, tbl);
      step();
    end
    update = '0;
    if (dropped != dropped_before + 1 || drop_log.size() != 1 || drop_log[0] != cycle) begin
      fail($sformatf(
           "%0d drops for %0d changes into an empty queue of %0d",
           dropped - dropped_before,
           Depth + 1,
           Depth
           ));
    end
    repeat (2 * Depth * (MaxWait + 2) + 8) step();
    idle();
    if (pending_total() != 0) fail("queued changes did not land behind a busy bank");
    drain();
  endtask

  // The sweep answers nothing; afterwards every row reads as zero
  task automatic sweep_test();
    int unsigned reads;
    block_t block;
    reads  = 0;
    enable = 1'b1;
    while (busy) begin
      block = pool_block();
      predict(block);
      base_taken = 2'($urandom);
      step();
      if (resp_valid || resp_meta[0].provider != 0 || resp_meta[1].provider != 0) begin
        fail("answer during the reset sweep");
      end
      reads++;
    end
    idle();
    step();
    if (resp_valid) fail("answer to a read in the last cycle of the sweep");
    if (reads + 1 < Rows) fail($sformatf("sweep lasted %0d cycles", reads));
    read_all(0);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < PcPool; i++) pc_pool[i] = random_pc();
    for (int i = 0; i < HistPool; i++) hist_pool[i] = random_hist();
    errors   = 0;
    enable   = 1'b1;
    req_pc   = '0;
    req_hist = '0;
    idle();

    // An access and an update in the first cycle after reset: no answer, the update is dropped
    do_reset(3);
    predict(pool_block());
    update = provider_update(pool_block(), 0);
    #3;
    if (table_drop == '0) fail("update in the first cycle after reset not dropped");
    step();
    update = '0;
    #3;
    if (!drop) fail("drop of the first cycle after reset not reported");
    if (resp_valid) fail("answer to a read in the first cycle after reset");
    sweep_test();

    for (int tbl = 0; tbl < Tables; tbl++) begin
      hold_test(tbl);
      free_bank_test(tbl);
      full_queue_test(tbl);
    end

    // Training traffic, then every row read back
    random_traffic(RandomCycles / 2, 60);
    drain();
    read_all(0);
    read_all(1);

    // Aging: train until the period ends, with traffic running over the walk
    while (age_walks == 0) begin
      random_traffic(2000, 100);
      random_traffic(500, 30);
    end
    drain();
    read_all(0);
    if (age_walks == 0) fail("no aging walk");

    // Reset in mid-traffic: the sweep must clear what was written
    random_traffic(RandomCycles / 4, 70);
    #3;
    do_reset(2);
    sweep_test();
    random_traffic(RandomCycles / 4, 60);
    drain();
    read_all(1);

    hits_text = "";
    for (int tbl = 0; tbl < Tables; tbl++)
    hits_text = $sformatf("%s %0d", hits_text, resp_hits[tbl]);
    $display("tb_tage: small %0d, %0d responses checked, hits per table%s, %0d used the alternate",
             Small, checked_resp, hits_text, used_alt_seen);
    $display("tb_tage: %0d rows written (%0d trains, %0d with a matching tag, %0d allocations)",
             landed, trains_landed, trains_matched, allocs_landed);
    $display("tb_tage: %0d allocations met a useful entry and left it", allocs_blocked);
    $display("tb_tage: %0d useful clears, %0d dropped, %0d held, %0d use-alt moves, %0d walks",
             clears_landed, dropped, held, use_alt_moves, age_walks);
    if (errors != 0 || checked_resp == 0 || used_alt_seen == 0 || trains_matched == 0 ||
        allocs_landed == 0 || allocs_blocked == 0 || clears_landed == 0 || dropped == 0 ||
        held == 0 || use_alt_moves == 0 || age_walks == 0 || resp_hits[Tables-1] == 0) begin
      $error("tb_tage FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_tage PASSED");
    $finish;
  end

endmodule
