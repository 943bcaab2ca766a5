// Random-stimulus bench of the update-queue harness, whose assertions do the checking
module tb_formal_updq;
  import sq_pkg::*;
  import sq_formal_pkg::*;

  parameter bit Rmw = 1'b1;
  parameter int unsigned Cycles = 20000;

  localparam int unsigned Rows = 1 << UpdqRowBits;

  logic clk;
  logic rst_n;
  logic push_valid;
  logic push_bank;
  logic [UpdqRowBits-1:0] push_row;
  logic pred_valid;
  logic pred_kill;
  logic pred_bank;
  logic watch_first;
  logic watch_second;
  logic aged;
  logic redirect;
  logic be_redirect;
  logic after_redirect;
  logic after_be_redirect;
  logic second_after_be;
  int unsigned aged_cycles;
  int unsigned yield_cycles;
  int unsigned second_yield_cycles;
  int unsigned pushes;

  sq_formal_updq #(
      .Rmw(Rmw)
  ) u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .push_valid_i  (push_valid),
      .push_bank_i   (push_bank),
      .push_row_i    (push_row),
      .pred_valid_i  (pred_valid),
      .pred_kill_i   (pred_kill),
      .pred_bank_i   (pred_bank),
      .watch_first_i (watch_first),
      .watch_second_i(watch_second),
      .aged_o        (aged)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reset between runs, so the two marked updates are chosen again
  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    push_valid = 1'b0;
    push_bank = 1'b0;
    push_row = '0;
    pred_valid = 1'b0;
    pred_kill = 1'b0;
    pred_bank = 1'b0;
    watch_first = 1'b0;
    watch_second = 1'b0;
    redirect = 1'b0;
    be_redirect = 1'b0;
    after_redirect = 1'b0;
    after_be_redirect = 1'b0;
    second_after_be = 1'b0;
    aged_cycles = 0;
    yield_cycles = 0;
    second_yield_cycles = 0;
    pushes = 0;
    rst_n = 1'b0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n = cycle % 200 > 2;
      push_valid = rst_n && $urandom_range(99) < 60;
      push_bank = 1'($urandom);
      push_row = UpdqRowBits'($urandom_range(cycle % 1000 < 500 ? 0 : Rows - 1));
      watch_first = $urandom_range(9) == 0;
      watch_second = $urandom_range(3) == 0;
      // A redirect cycle makes no read. The cycle after it reads even when an update is aged, and
      // so does the second cycle after a back-end redirect.
      second_after_be = after_be_redirect;
      after_redirect = redirect;
      after_be_redirect = be_redirect;
      redirect = rst_n && $urandom_range(99) < 10;
      be_redirect = redirect && $urandom_range(1) == 0;
      #1;
      pred_valid = rst_n && !redirect && (after_redirect || second_after_be || !aged) &&
          $urandom_range(99) < 80;
      // A back-end redirect kills the read it meets late
      pred_kill = be_redirect && $urandom_range(99) < 80;
      // Reads stay on bank 0 in the first half of each run, so that updates there age
      pred_bank = (cycle % 200 < 100) ? 1'b0 : 1'($urandom);
      if (aged) aged_cycles++;
      if (aged && pred_valid) yield_cycles++;
      if (aged && pred_valid && second_after_be && !after_redirect) second_yield_cycles++;
      if (push_valid) pushes++;
    end
    $display(
        "FORMAL-TB updq Rmw=%0d pushes %0d, aged cycles %0d, reads while aged %0d (%0d second)",
        Rmw, pushes, aged_cycles, yield_cycles, second_yield_cycles);
    if (aged_cycles == 0 || second_yield_cycles == 0 || pushes == 0) begin
      $fatal(1, "FORMAL-TB updq: no aged update met a read two cycles after a back-end redirect");
    end
    $display("FORMAL-TB updq PASS");
    $finish;
  end

endmodule
