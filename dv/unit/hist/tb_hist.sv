// Unit testbench of the global history: random blocks and restores against a plain bit list
module tb;
  import sq_pkg::*;

  parameter bit Small = 1'b0;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int unsigned Tables = Cfg.TageTables;
  localparam int unsigned HistBits = Cfg.GhistBits;
  localparam int unsigned IdxBits = $clog2(Cfg.TageRows);
  localparam int unsigned KeepBits = 1024;
  localparam int unsigned SavedBlocks = 64;
  localparam int unsigned RestoreReach = Cfg.FtqEntries;

  logic clk;
  logic rst_n;
  sq_hist_cp_t cur;
  logic s0_fire;
  sq_hist_bits_t s0_bits;
  logic restore;
  sq_hist_cp_t restore_cp;
  sq_hist_bits_t restore_bits;
  logic cancel;

  sq_hist #(
      .Cfg(Cfg)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cur_o         (cur),
      .s0_fire_i     (s0_fire),
      .s0_bits_i     (s0_bits),
      .restore_i     (restore),
      .restore_cp_i  (restore_cp),
      .restore_bits_i(restore_bits),
      .cancel_i      (cancel)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors;
  int unsigned checks;

  // Model: outcome bits of the path, newest first, and the number of bits since reset
  typedef struct {
    bit bits[$];
    longint unsigned total;
  } path_t;

  path_t path;

  function automatic void path_add(inout path_t state, input sq_hist_bits_t bits);
    for (int k = 0; k < int'(bits.count); k++) begin
      state.bits.push_front(bits.bits[k]);
      state.total++;
    end
    while (state.bits.size() > KeepBits) void'(state.bits.pop_back());
  endfunction

  // Closed form of a fold: bit i of the history goes to bit i mod width
  function automatic logic [15:0] fold_of(input path_t state, input int unsigned length,
                                          input int unsigned width);
    logic [15:0] result;
    result = '0;
    for (int unsigned i = 0; i < length && i < state.bits.size(); i++) begin
      result[i%width] ^= state.bits[i];
    end
    return result;
  endfunction

  function automatic sq_hist_cp_t expected_cp(input path_t state);
    sq_hist_cp_t cp;
    cp = '0;
    cp.ptr = GhistPtrBits'(state.total % HistBits);
    for (int unsigned t = 0; t < Tables; t++) begin
      cp.idx[t]  = MaxTageIdxBits'(fold_of(state, Cfg.TageHist[t], IdxBits));
      cp.tag0[t] = TageTagBits'(fold_of(state, Cfg.TageHist[t], TageTagBits));
      cp.tag1[t] = (TageTagBits - 1)'(fold_of(state, Cfg.TageHist[t], TageTagBits - 1));
    end
    return cp;
  endfunction

  function automatic sq_hist_bits_t random_bits();
    sq_hist_bits_t bits;
    bits.count = 2'($urandom_range(2));
    bits.bits  = 2'($urandom);
    if (bits.count < 2) bits.bits[1] = 1'b0;
    if (bits.count < 1) bits.bits[0] = 1'b0;
    return bits;
  endfunction

  // Checkpoints of fired blocks: the design's and the model's
  sq_hist_cp_t saved_cp[$];
  path_t saved_path[$];

  task automatic check_cur(input string when);
    sq_hist_cp_t expected;
    expected = expected_cp(path);
    checks++;
    if (cur !== expected) begin
      errors++;
      $error("%s: history %p, expected %p (%0d bits)", when, cur, expected, path.total);
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    s0_fire = 1'b0;
    restore = 1'b0;
    cancel = 1'b0;
    s0_bits = '0;
    restore_bits = '0;
    restore_cp = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    path.bits.delete();
    path.total = 0;
    saved_cp.delete();
    saved_path.delete();
  endtask

  int unsigned restores;
  int unsigned both;
  int unsigned cancels;
  longint unsigned first_half_bits;
  int unsigned seed;

  initial begin
    int unsigned cycles;
    int unsigned pick;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    restores = 0;
    both = 0;
    cancels = 0;
    cycles = 80000;

    do_reset();
    #1;
    check_cur("after reset");

    for (int unsigned i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (i == cycles / 2) begin
        first_half_bits = path.total;
        do_reset();
        #1;
        check_cur("after the second reset");
        @(negedge clk);
      end

      // Stimulus
      restore = 1'b0;
      restore_bits = '0;
      restore_cp = '0;
      cancel = 1'b0;
      s0_fire = ($urandom_range(3) != 0);
      s0_bits = random_bits();
      if ($urandom_range(15) == 0) begin
        // A cancelled cycle, with or without a restore, changes nothing
        cancel = 1'b1;
        s0_fire = 1'b0;
        if (saved_cp.size() > 0 && $urandom_range(1) == 0) begin
          restore = 1'b1;
          restore_cp = saved_cp[$urandom_range(saved_cp.size() - 1)];
          restore_bits = random_bits();
        end
        cancels++;
      end else if (saved_cp.size() > 0 && $urandom_range(11) == 0) begin
        // Mostly a recent block, now and then one as old as the FTQ allows
        pick = $urandom_range(($urandom_range(3) != 0) ? 3 : RestoreReach - 1);
        if (pick >= saved_cp.size()) pick = saved_cp.size() - 1;
        pick = saved_cp.size() - 1 - pick;
        restore = 1'b1;
        restore_cp = saved_cp[pick];
        restore_bits = random_bits();
        path = saved_path[pick];
        path_add(path, restore_bits);
        // Blocks younger than the restored one are gone
        while (saved_cp.size() > pick + 1) begin
          void'(saved_cp.pop_back());
          void'(saved_path.pop_back());
        end
        restores++;
        if (s0_fire) both++;
      end
      #1;
      check_cur(cancel ? "cancelled cycle" : (restore ? "restore cycle" : "plain cycle"));

      if (s0_fire) begin
        saved_cp.push_back(cur);
        saved_path.push_back(path);
        if (saved_cp.size() > SavedBlocks) begin
          void'(saved_cp.pop_front());
          void'(saved_path.pop_front());
        end
        path_add(path, s0_bits);
      end
    end
    @(negedge clk);
    s0_fire = 1'b0;
    restore = 1'b0;
    #1;
    check_cur("end");

    if (restores < 100 || both < 50 || cancels < 100) begin
      errors++;
      $error("only %0d restores, %0d with a block, %0d cancels", restores, both, cancels);
    end
    if (first_half_bits < 4 * HistBits || path.total < 4 * HistBits) begin
      errors++;
      $error("the buffer wrapped fewer than four times between resets");
    end
    $display("tb: %0d restores (%0d with a block), %0d bits since the last reset", restores, both,
             path.total);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb: %0d checks failed", errors);
    $finish;
  end

endmodule
