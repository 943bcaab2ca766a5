// Unit testbench of the return stack: overflow, random actions and restores against a model
module tb;
  import sq_pkg::*;

  parameter bit Small = 1'b0;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int unsigned Entries = Cfg.RasEntries;
  localparam int unsigned SavedBlocks = 64;
  localparam int unsigned RestoreReach = Cfg.FtqEntries;

  typedef logic [VaddrBits-2:0] entry_t;

  logic clk;
  logic rst_n;
  logic top_valid;
  sq_vaddr_t top;
  sq_ras_cp_t cur;
  logic s0_fire;
  sq_ras_act_t s0_act;
  logic restore;
  sq_ras_cp_t restore_cp;
  sq_ras_act_t restore_act;
  logic cancel;

  sq_ras #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .top_valid_o  (top_valid),
      .top_o        (top),
      .cur_o        (cur),
      .s0_fire_i    (s0_fire),
      .s0_act_i     (s0_act),
      .restore_i    (restore),
      .restore_cp_i (restore_cp),
      .restore_act_i(restore_act),
      .cancel_i     (cancel)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors;
  int unsigned checks;

  // Model of the stack as the specification describes it
  typedef struct {
    entry_t entry[Entries];
    int unsigned ptr;
    int unsigned depth;
  } stack_t;

  stack_t model;

  function automatic void model_push(inout stack_t stack, input entry_t address);
    stack.ptr = (stack.ptr + 1) % Entries;
    stack.entry[stack.ptr] = address;
    if (stack.depth < Entries) stack.depth++;
  endfunction

  function automatic void model_pop(inout stack_t stack);
    stack.ptr = (stack.ptr + Entries - 1) % Entries;
    if (stack.depth > 0) stack.depth--;
  endfunction

  function automatic void model_act(inout stack_t stack, input sq_ras_act_t act);
    unique case (act.op)
      SqRasPush: model_push(stack, act.push);
      SqRasPop:  model_pop(stack);
      SqRasPopPush: begin
        model_pop(stack);
        model_push(stack, act.push);
      end
      default:   ;
    endcase
  endfunction

  function automatic sq_ras_cp_t model_cp(input stack_t stack);
    sq_ras_cp_t cp;
    cp = '0;
    cp.ptr = RasPtrBits'(stack.ptr);
    cp.depth = (RasPtrBits + 1)'(stack.depth);
    if (stack.depth > 0) cp.top = stack.entry[stack.ptr];
    return cp;
  endfunction

  function automatic void model_restore(inout stack_t stack, input sq_ras_cp_t cp,
                                        input sq_ras_act_t act);
    stack.ptr = int'(cp.ptr);
    stack.depth = int'(cp.depth);
    stack.entry[stack.ptr] = cp.top;
    model_act(stack, act);
  endfunction

  function automatic sq_ras_act_t random_act();
    sq_ras_act_t act;
    act.op   = sq_ras_op_e'($urandom_range(3));
    act.push = {$urandom, 15'($urandom)};
    return act;
  endfunction

  task automatic check_cur(input string when);
    sq_ras_cp_t expected;
    expected = model_cp(model);
    checks++;
    if (cur !== expected || top_valid !== (model.depth > 0) ||
        (model.depth > 0 && top !== {expected.top, 1'b0})) begin
      errors++;
      $error("%s: checkpoint %p top %b %h, expected %p", when, cur, top_valid, top, expected);
    end
  endtask

  task automatic quiet();
    s0_fire = 1'b0;
    s0_act = '0;
    restore = 1'b0;
    restore_cp = '0;
    restore_act = '0;
    cancel = 1'b0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    quiet();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model.ptr = 0;
    model.depth = 0;
  endtask

  // One S0 action in a cycle, checked before it takes effect
  task automatic fire(input sq_ras_act_t act);
    @(negedge clk);
    quiet();
    s0_fire = 1'b1;
    s0_act  = act;
    #1;
    check_cur("directed");
    model_act(model, act);
  endtask

  sq_ras_cp_t saved_cp[$];
  stack_t saved_stack[$];
  int unsigned restores;
  int unsigned both;
  int unsigned cancels;
  int unsigned overflows;
  int unsigned seed;

  initial begin
    int unsigned pick;
    sq_ras_act_t act;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    restores = 0;
    both = 0;
    cancels = 0;
    overflows = 0;

    do_reset();
    #1;
    check_cur("after reset");

    // Overflow: the oldest entries are overwritten, the newest come back in reverse order
    for (int unsigned i = 0; i < Entries + 3; i++) begin
      act.op   = SqRasPush;
      act.push = entry_t'(48'h1000 + 4 * i);
      fire(act);
    end
    for (int unsigned i = 0; i < Entries; i++) begin
      fire('{op: SqRasPop, push: '0});
      checks++;
      if (!top_valid || top !== sq_vaddr_t'(2 * (48'h1000 + 4 * 48'(Entries + 2 - i)))) begin
        errors++;
        $error("pop %0d after overflow gave %b %h", i, top_valid, top);
      end
    end
    @(negedge clk);
    quiet();
    #1;
    check_cur("emptied");
    checks++;
    if (top_valid) begin
      errors++;
      $error("stack not empty after as many pops as entries");
    end

    // Random blocks and restores
    for (int unsigned i = 0; i < 60000; i++) begin
      @(negedge clk);
      if (i == 30000) begin
        do_reset();
        saved_cp.delete();
        saved_stack.delete();
        #1;
        check_cur("after the second reset");
        @(negedge clk);
      end
      quiet();
      s0_fire = ($urandom_range(3) != 0);
      s0_act  = random_act();
      // Calls and returns in runs, so that the stack fills and empties
      if ((i / 200) % 2 == 0 && s0_act.op == SqRasPop) s0_act.op = SqRasPush;
      if ((i / 200) % 2 == 1 && s0_act.op == SqRasPush) s0_act.op = SqRasPop;
      if ($urandom_range(15) == 0) begin
        // A cancelled cycle, with or without a restore, changes nothing
        cancel = 1'b1;
        s0_fire = 1'b0;
        if (saved_cp.size() > 0 && $urandom_range(1) == 0) begin
          restore = 1'b1;
          restore_cp = saved_cp[$urandom_range(saved_cp.size() - 1)];
          restore_act = random_act();
        end
        cancels++;
      end else if (saved_cp.size() > 0 && $urandom_range(9) == 0) begin
        pick = $urandom_range(($urandom_range(3) != 0) ? 3 : RestoreReach - 1);
        if (pick >= saved_cp.size()) pick = saved_cp.size() - 1;
        pick = saved_cp.size() - 1 - pick;
        restore = 1'b1;
        restore_cp = saved_cp[pick];
        restore_act = random_act();
        // The model keeps its entries: only pointer, depth and top come back
        model_restore(model, model_cp(saved_stack[pick]), restore_act);
        while (saved_cp.size() > pick + 1) begin
          void'(saved_cp.pop_back());
          void'(saved_stack.pop_back());
        end
        restores++;
        if (s0_fire) both++;
      end
      #1;
      check_cur(cancel ? "cancelled cycle" : (restore ? "restore cycle" : "plain cycle"));
      if (model.depth == Entries) overflows++;
      if (s0_fire) begin
        saved_cp.push_back(cur);
        saved_stack.push_back(model);
        if (saved_cp.size() > SavedBlocks) begin
          void'(saved_cp.pop_front());
          void'(saved_stack.pop_front());
        end
        model_act(model, s0_act);
      end
    end
    @(negedge clk);
    quiet();
    #1;
    check_cur("end");

    if (restores < 1000 || both < 500 || overflows < 100 || cancels < 1000) begin
      errors++;
      $error("only %0d restores, %0d with a block, %0d cycles full, %0d cancels", restores, both,
             overflows, cancels);
    end
    $display("tb: %0d restores (%0d with a block), %0d cycles full", restores, both, overflows);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb: %0d checks failed", errors);
    $finish;
  end

endmodule
