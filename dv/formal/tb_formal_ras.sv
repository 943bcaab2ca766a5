// Random-stimulus bench of the return-stack harness, whose assertions do the checking. Pops of an
// empty stack are left out, as in the proof that make formal runs.
module tb_formal_ras;
  import sq_pkg::*;
  import sq_formal_pkg::*;

  parameter int unsigned Cycles = 20000;

  logic clk;
  logic rst_n;
  logic s0_fire;
  sq_ras_op_e s0_op;
  logic [RasFreeBits-1:0] s0_push;
  logic capture;
  logic restore;
  sq_ras_op_e restore_op;
  logic [RasFreeBits-1:0] restore_push;
  logic top_valid;
  logic saved_valid;
  logic saved_empty;
  int unsigned restores;
  int unsigned full_pushes;

  sq_formal_ras #(
      .EmptyPop(1'b1)
  ) u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s0_fire_i     (s0_fire),
      .s0_op_i       (s0_op),
      .s0_push_i     (s0_push),
      .capture_i     (capture),
      .restore_i     (restore),
      .restore_op_i  (restore_op),
      .restore_push_i(restore_push),
      .top_valid_o   (top_valid),
      .saved_valid_o (saved_valid),
      .saved_empty_o (saved_empty)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic sq_ras_op_e pick_op(input logic empty);
    sq_ras_op_e op;
    op = sq_ras_op_e'($urandom_range(3));
    if (empty && (op == SqRasPop || op == SqRasPopPush) && $urandom_range(1) == 0) op = SqRasPush;
    return op;
  endfunction

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    s0_fire = 1'b0;
    s0_op = SqRasNone;
    s0_push = '0;
    capture = 1'b0;
    restore = 1'b0;
    restore_op = SqRasNone;
    restore_push = '0;
    restores = 0;
    full_pushes = 0;
    rst_n = 1'b0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n = cycle % 300 > 2;
      capture = rst_n && $urandom_range(3) == 0;
      restore = rst_n && saved_valid && $urandom_range(5) == 0;
      restore_op = pick_op(saved_empty);
      restore_push = RasFreeBits'($urandom);
      #1;
      s0_fire = rst_n && $urandom_range(3) != 0;
      s0_op   = pick_op(!top_valid);
      s0_push = RasFreeBits'($urandom);
      if (restore) restores++;
      if (s0_fire && s0_op == SqRasPush && u_harness.cur_depth == 3'(RasCfg.RasEntries)) begin
        full_pushes++;
      end
    end
    $display("FORMAL-TB ras restores %0d, pushes on a full stack %0d", restores, full_pushes);
    if (restores == 0 || full_pushes == 0) $fatal(1, "FORMAL-TB ras: stimulus too weak");
    $display("FORMAL-TB ras PASS");
    $finish;
  end

endmodule
