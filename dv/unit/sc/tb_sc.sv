// Unit testbench of the statistical corrector against a model of its counters and threshold
module tb_sc;
  import sq_pkg::*;

  parameter bit Small = 1'b0;
  parameter int unsigned Blocks = 6000;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int unsigned Tables = ScTables + 1;
  localparam int unsigned Banks = Cfg.PredBanks;
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned RowBits = $clog2(Cfg.ScRows);
  localparam int unsigned BiasBits = RowBits + BankBits;
  localparam int unsigned TageIndexBits = $clog2(Cfg.TageRows);
  localparam int unsigned Places = Banks * Cfg.ScRows;
  localparam int unsigned PcPool = 12;
  localparam int unsigned HistPool = 6;
  localparam int unsigned InFlight = 12;

  // DUT
  logic clk;
  logic rst_n;
  logic enable;
  logic req_want;
  logic req_valid;
  sq_vaddr_t req_pc;
  sq_hist_cp_t req_hist;
  logic resp_valid;
  logic [1:0][1:0] resp_dir;
  logic signed [1:0][1:0][ScSumBits-1:0] resp_sum;
  logic [1:0][1:0][1:0] resp_invert;
  sq_pred_update_t update;
  logic drop;
  logic busy;
  logic aged;

  sq_sc #(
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
      .resp_dir_o   (resp_dir),
      .resp_sum_o   (resp_sum),
      .resp_invert_o(resp_invert),
      .update_i     (update),
      .drop_o       (drop),
      .busy_o       (busy),
      .aged_o       (aged)
  );

  // Like the BPU, no prediction read while an update is aged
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

  // Probes: queue occupancy and drops of every table, threshold flops
  logic [Tables-1:0] queue_busy;
  logic [Tables-1:0] table_drop;

  for (genvar tbl = 0; tbl < Tables; tbl++) begin : g_probe
    assign queue_busy[tbl] = dut.g_table[tbl].u_table.queue_count != '0;
    assign table_drop[tbl] = dut.g_table[tbl].u_table.upd_drop_o;
  end

  // Model
  int ctr[Tables][Places][2][2];
  int theta;
  int tc;

  function automatic int fold(input logic [VaddrBits-2:0] addr, input int width);
    int result;
    result = 0;
    for (int pos = 0; pos < VaddrBits - 1; pos++) begin
      if (addr[pos]) result = result ^ (1 << (pos % width));
    end
    return result;
  endfunction

  // Place of every table (bank in the low bits) and the half of the history tables
  function automatic void place(input sq_vaddr_t pc, input sq_hist_cp_t hist, output int at[Tables],
                                output int half[Tables]);
    at[0]   = fold(pc[VaddrBits-1:1], BiasBits);
    half[0] = 0;
    for (int tbl = 0; tbl < ScTables; tbl++) begin
      int index;
      index = fold(pc[VaddrBits-1:1], TageIndexBits) ^ int'(hist.idx[tbl][TageIndexBits-1:0]);
      at[tbl+1] = index % Places;
      half[tbl+1] = $countones(index >> BiasBits) % 2;
    end
  endfunction

  function automatic int model_sum(input sq_vaddr_t pc, input sq_hist_cp_t hist, input int slot,
                                   input int dir);
    int at[Tables];
    int half[Tables];
    int total;
    place(pc, hist, at, half);
    total = 2 * ctr[0][at[0]][slot][dir] + 1;
    for (int tbl = 1; tbl < Tables; tbl++) total += 2 * ctr[tbl][at[tbl]][slot][half[tbl]] + 1;
    return total;
  endfunction

  // Blocks in flight between prediction and commit
  typedef struct {
    sq_vaddr_t pc;
    sq_hist_cp_t hist;
    sq_tage_meta_t tage;
    sq_sc_meta_t sc;
    logic [1:0] confident;
  } block_t;

  block_t flight[$];
  sq_vaddr_t pc_pool[PcPool];
  sq_hist_cp_t hist_pool[HistPool];

  int errors;
  int checked_reads;
  int inverts_right;
  int inverts_wrong;
  int drops_seen;
  int updates_sent;
  int theta_moves;

  // Outcome of a slot: mostly a fixed function of the block and history, so that the corrector
  // has something to learn, and TAGE's guess is often wrong. The function flips now and then, so
  // that a trained corrector is confidently wrong for a while and the threshold rises.
  logic flip;

  function automatic logic outcome_of(input sq_vaddr_t pc, input sq_hist_cp_t hist, input int slot);
    return ^{pc[9:1], hist.idx[0][3:0], hist.idx[2][1:0], slot[0], flip};
  endfunction

  task automatic check(input logic cond, input string what);
    if (!cond) begin
      errors++;
      if (errors < 20) $error("tb_sc: %s", what);
    end
  endtask

  // Model of a commit update, applied where the table accepted it
  task automatic model_update(input sq_pred_update_t upd, input logic [Tables-1:0] dropped);
    int at[Tables];
    int half[Tables];
    logic [1:0] trains;
    int old_theta;
    place(upd.pc, upd.meta.hist, at, half);
    trains = '0;
    old_theta = theta;
    for (int slot = 0; slot < 2; slot++) begin
      int   sum;
      int   magnitude;
      logic sc_taken;
      logic outcome;
      logic eligible;
      logic unsure;
      sum = int'(upd.meta.sc[slot].sum);
      magnitude = sum < 0 ? -sum : sum;
      sc_taken = sum >= 0;
      outcome = upd.br_taken[slot];
      eligible = upd.meta.sc[slot].valid && upd.pd.cfi[slot].valid &&
          upd.pd.cfi[slot].kind == SqCfiBranch && upd.pd.cfi[slot].offset <= upd.end_offset &&
          upd.pred_slots[slot].valid && upd.pred_slots[slot].offset == upd.pd.cfi[slot].offset;
      unsure = magnitude < theta;
      if (eligible && (sc_taken != outcome || unsure)) trains[slot] = 1'b1;
      if (eligible && sc_taken != upd.meta.tage[slot].taken) begin
        if (sc_taken != outcome) begin
          tc++;
          if (tc == 31) begin
            tc = 0;
            if (theta < 255) theta++;
          end
        end else if (unsure) begin
          tc--;
          if (tc == -32) begin
            tc = 0;
            if (theta > 1) theta--;
          end
        end
      end
    end
    if (theta != old_theta) theta_moves++;
    for (int tbl = 0; tbl < Tables; tbl++) begin
      if (trains != '0 && !dropped[tbl]) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (trains[slot]) begin
            int col;
            col = tbl == 0 ? int'(upd.meta.tage[slot].taken) : half[tbl];
            if (upd.br_taken[slot] && ctr[tbl][at[tbl]][slot][col] < 31) begin
              ctr[tbl][at[tbl]][slot][col]++;
            end
            if (!upd.br_taken[slot] && ctr[tbl][at[tbl]][slot][col] > -32) begin
              ctr[tbl][at[tbl]][slot][col]--;
            end
          end
        end
      end
    end
  endtask

  // Commit update of a block in flight, with a random pre-decode view of its two slots
  function automatic sq_pred_update_t make_update(input block_t blk);
    sq_pred_update_t upd;
    upd = '0;
    upd.valid = 1'b1;
    upd.pc = blk.pc;
    upd.end_offset = sq_hw_t'($urandom_range(8, 15));
    for (int slot = 0; slot < 2; slot++) begin
      sq_hw_t offset;
      offset = sq_hw_t'(slot == 0 ? $urandom_range(0, 5) : $urandom_range(6, 12));
      upd.pd.cfi[slot].valid = $urandom_range(0, 15) != 0;
      upd.pd.cfi[slot].kind = $urandom_range(0, 7) == 0 ? SqCfiJump : SqCfiBranch;
      upd.pd.cfi[slot].offset = offset;
      upd.pred_slots[slot].valid = $urandom_range(0, 15) != 0;
      upd.pred_slots[slot].offset = $urandom_range(0, 15) == 0 ? offset + 1'b1 : offset;
      upd.br_taken[slot] = $urandom_range(0, 9) < 8 ? outcome_of(blk.pc, blk.hist, slot) :
          1'($urandom_range(0, 1));
    end
    upd.meta.tage = blk.tage;
    upd.meta.sc   = blk.sc;
    upd.meta.hist = blk.hist;
    return upd;
  endfunction

  // Model sums at the time of a read
  int expect_sum_q[2][2];

  initial begin
    sq_hist_cp_t hist;
    rst_n = 1'b0;
    enable = 1'b1;
    req_want = 1'b0;
    req_pc = '0;
    req_hist = '0;
    update = '0;
    errors = 0;
    checked_reads = 0;
    inverts_right = 0;
    inverts_wrong = 0;
    drops_seen = 0;
    updates_sent = 0;
    theta_moves = 0;
    theta = 24;
    tc = 0;
    flip = 1'b0;
    for (int tbl = 0; tbl < Tables; tbl++) begin
      for (int at = 0; at < Places; at++) begin
        for (int slot = 0; slot < 2; slot++) begin
          ctr[tbl][at][slot] = '{0, 0};
        end
      end
    end
    for (int pc = 0; pc < PcPool; pc++) begin
      pc_pool[pc] = {$urandom, $urandom};
      pc_pool[pc][0] = 1'b0;
    end
    for (int idx = 0; idx < HistPool; idx++) begin
      hist = '0;
      for (int tbl = 0; tbl < Cfg.TageTables; tbl++) begin
        hist.idx[tbl]  = MaxTageIdxBits'($urandom_range(0, Cfg.TageRows - 1));
        hist.tag0[tbl] = TageTagBits'($urandom);
        hist.tag1[tbl] = (TageTagBits - 1)'($urandom);
      end
      hist.ptr = GhistPtrBits'($urandom);
      hist_pool[idx] = hist;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset sweep: reads are refused until it ends
    req_want = 1'b1;
    req_pc = pc_pool[0];
    @(negedge clk);
    check(busy, "no sweep after reset");
    while (busy) @(negedge clk);
    req_want = 1'b0;
    @(negedge clk);
    check(!resp_valid, "response to a read made during the sweep");

    for (int blk = 0; blk < Blocks; blk++) begin
      logic read_now;
      logic update_now;
      int   gap;
      read_now   = $urandom_range(0, 3) != 0;
      update_now = flight.size() > InFlight || (flight.size() > 0 && $urandom_range(0, 2) == 0);
      // Quiet stretches let the queues drain, so that reads can be checked exactly
      if ($urandom_range(0, 5) == 0) begin
        req_want = 1'b0;
        update = '0;
        gap = $urandom_range(1, 16);
        repeat (gap) step(1'b0, 1'b0);
      end
      enable = (blk % 1000) < 900 || $urandom_range(0, 1) == 0;
      if (blk % 1500 == 1499) flip = !flip;
      step(read_now, update_now);
    end
    req_want = 1'b0;
    update   = '0;
    repeat (40) step(1'b0, 1'b0);

    // Both slots of one update across a threshold step. Slot 1 sits at the edge of the
    // threshold, so whether it is unsure depends on taking the threshold that slot 0 left.
    for (int side = 0; side < 2; side++) begin
      logic up;
      int   limit;
      int   guard;
      int   old_theta;
      up = side == 0;
      limit = up ? 30 : -31;
      guard = 0;
      while (tc != limit && guard < 400) begin
        // Slot 0 alone: wrong against TAGE moves tc up, right and unsure against TAGE moves it down
        send(directed(up ? 10 : -2, !up, 1'b0, 0, 1'b0, 1'b0, 2'b01));
        repeat (4) send('0);
        guard++;
      end
      check(tc == limit, $sformatf("tc did not reach %0d", limit));
      old_theta = theta;
      send(directed(up ? 10 : -2, !up, 1'b0, up ? -old_theta : -(old_theta - 1), 1'b1, 1'b0, 2'b11
           ));
      check(theta == (up ? old_theta + 1 : old_theta - 1), "directed threshold step");
      check(tc == (up ? -1 : 0), "directed tc after the step");
      repeat (12) send('0);
    end

    // Threshold floor and ceiling: a full tc period past each bound leaves it there
    for (int side = 0; side < 2; side++) begin
      logic up;
      int   bound;
      int   guard;
      up = side == 1;
      bound = up ? 255 : 1;
      guard = 0;
      // A sum of 0 is taken and below every threshold, so it stays unsure down to a threshold of 1
      while (theta != bound && guard < 20000) begin
        send(directed(up ? 10 : 0, 1'b0, !up, 0, 1'b0, 1'b0, 2'b01));
        guard++;
      end
      repeat (40) send(directed(up ? 10 : 0, 1'b0, !up, 0, 1'b0, 1'b0, 2'b01));
      check(theta == bound && dut.threshold_q == ScThresholdBits'(bound), $sformatf(
            "threshold %0d did not stay at %0d", dut.threshold_q, bound));
      repeat (12) send('0);
    end

    check(checked_reads > Blocks / 20, $sformatf("only %0d exact reads", checked_reads));
    check(inverts_right > 0, "the corrector never inverted TAGE rightly");
    check(updates_sent > Blocks / 4, $sformatf("only %0d updates", updates_sent));
    $display("tb_sc: %0d exact reads, %0d updates, %0d drops, inverted %0d right and %0d wrong,",
             checked_reads, updates_sent, drops_seen, inverts_right, inverts_wrong);
    $display("tb_sc: threshold %0d after %0d moves, tc %0d", theta, theta_moves, tc);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  // An update with both slots trained by TAGE's rules and the given sums, TAGE directions and
  // outcomes, sent alone
  function automatic sq_pred_update_t directed(input int sum0, input logic tage0, input logic out0,
                                               input int sum1, input logic tage1, input logic out1,
                                               input logic [1:0] slots);
    sq_pred_update_t upd;
    upd = '0;
    upd.valid = 1'b1;
    upd.pc = pc_pool[1];
    upd.end_offset = sq_hw_t'(15);
    upd.meta.hist = hist_pool[1];
    for (int slot = 0; slot < 2; slot++) begin
      upd.pd.cfi[slot].valid = slots[slot];
      upd.pd.cfi[slot].kind = SqCfiBranch;
      upd.pd.cfi[slot].offset = sq_hw_t'(4 + 4 * slot);
      upd.pred_slots[slot].valid = slots[slot];
      upd.pred_slots[slot].offset = sq_hw_t'(4 + 4 * slot);
      upd.meta.sc[slot].valid = 1'b1;
    end
    upd.meta.sc[0].sum = ScSumBits'(sum0);
    upd.meta.sc[1].sum = ScSumBits'(sum1);
    upd.meta.tage[0].taken = tage0;
    upd.meta.tage[1].taken = tage1;
    upd.br_taken = {out1, out0};
    return upd;
  endfunction

  task automatic send(input sq_pred_update_t upd);
    logic [Tables-1:0] dropped;
    req_want = 1'b0;
    update   = upd;
    #1;
    dropped = update.valid ? table_drop : '0;
    if (update.valid) begin
      updates_sent++;
      model_update(update, dropped);
    end
    @(negedge clk);
    check(drop == (dropped != '0), "drop_o does not follow the tables' drops");
    if (drop) drops_seen++;
    check(dut.threshold_q == ScThresholdBits'(theta) && dut.tc_q == ScTcBits'(tc), $sformatf(
          "threshold %0d tc %0d, model %0d %0d", dut.threshold_q, $signed(dut.tc_q), theta, tc));
    check(!resp_valid, "response without a read");
  endtask

  // One cycle from a negedge: drive, apply the update to the model, then check the response of
  // the previous read and the threshold at the next negedge
  task automatic step(input logic read_now, input logic update_now);
    block_t blk;
    logic [Tables-1:0] dropped;
    logic exact;
    logic read_made;
    logic drop_expected;

    blk.pc   = pc_pool[$urandom_range(0, PcPool-1)];
    blk.hist = hist_pool[$urandom_range(0, HistPool-1)];
    req_want = read_now;
    req_pc   = blk.pc;
    req_hist = blk.hist;
    update   = update_now ? make_update(flight.pop_front()) : '0;
    #1;

    // A read with every queue empty and no update pushed with it sees the model's counters
    read_made = req_valid && enable && !busy;
    exact = read_made && queue_busy == '0;
    for (int slot = 0; slot < 2; slot++) begin
      for (int dir = 0; dir < 2; dir++)
      expect_sum_q[slot][dir] = model_sum(blk.pc, blk.hist, slot, dir);
    end

    dropped = update.valid ? table_drop : '0;
    if (update.valid) begin
      updates_sent++;
      model_update(update, dropped);
    end
    drop_expected = dropped != '0;

    @(negedge clk);
    check(drop == drop_expected, "drop_o does not follow the tables' drops");
    if (drop) drops_seen++;
    check(dut.threshold_q == ScThresholdBits'(theta) && dut.tc_q == ScTcBits'(tc), $sformatf(
          "threshold %0d tc %0d, model %0d %0d", dut.threshold_q, $signed(dut.tc_q), theta, tc));
    check(resp_valid == read_made, "response valid differs from the read");

    if (read_made) begin
      blk.confident = 2'($urandom);
      for (int slot = 0; slot < 2; slot++) begin
        logic dir;
        logic invert;
        dir = 1'($urandom_range(0, 1));
        invert = resp_invert[slot][dir][blk.confident[slot]];
        blk.tage[slot] = '0;
        blk.tage[slot].taken = dir;
        blk.sc[slot].valid = 1'b1;
        blk.sc[slot].invert = invert;
        blk.sc[slot].sum = resp_sum[slot][dir];
        if (invert && outcome_of(blk.pc, blk.hist, slot) != dir) inverts_right++;
        if (invert && outcome_of(blk.pc, blk.hist, slot) == dir) inverts_wrong++;
      end
      if (exact) begin
        checked_reads++;
        for (int slot = 0; slot < 2; slot++) begin
          for (int dir = 0; dir < 2; dir++) begin
            int sum;
            int bound;
            sum = expect_sum_q[slot][dir];
            check(int'($signed(resp_sum[slot][dir])) == sum, $sformatf(
                  "slot %0d dir %0d sum %0d, model %0d",
                  slot,
                  dir,
                  int'($signed(
                      resp_sum[slot][dir]
                  )),
                  sum
                  ));
            check(resp_dir[slot][dir] == (sum >= 0), "corrector direction");
            for (int class_index = 0; class_index < 2; class_index++) begin
              bound = class_index ? 2 * theta : theta;
              check(resp_invert[slot][dir][class_index] == (dir ? sum <= -bound : sum >= bound),
                    $sformatf(
                    "invert slot %0d dir %0d class %0d, sum %0d threshold %0d",
                    slot,
                    dir,
                    class_index,
                    sum,
                    theta
                    ));
            end
          end
        end
      end
    end else begin
      // A block predicted without a corrector read trains nothing
      for (int slot = 0; slot < 2; slot++) begin
        blk.tage[slot] = '0;
        blk.tage[slot].taken = 1'($urandom_range(0, 1));
        blk.sc[slot] = '0;
      end
      check(resp_invert == '0, "inversion without a read");
    end
    if (req_valid) flight.push_back(blk);
  endtask

endmodule
