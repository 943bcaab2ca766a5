// Random-stimulus bench of the FTQ harness, whose assertions do the checking. The bench reads
// the harness's block table to commit and redirect only as the harness assumes.
module tb_formal_ftq;
  import sq_pkg::*;
  import sq_formal_pkg::*;

  parameter int unsigned Cycles = 20000;

  logic clk;
  logic rst_n;
  logic alloc_valid;
  logic fetch_ready;
  logic redirect_valid;
  sq_redir_kind_e redirect_kind;
  logic [1:0] redirect_idx;
  logic [3:0] redirect_offset;
  logic redirect_taken;
  logic summary_valid;
  logic [1:0] summary_idx;
  sq_pd_summary_t summary;
  logic [CommitWidth-1:0] commit_valid;
  logic alloc_ready;
  logic fetch_valid;
  int unsigned commits;
  int unsigned pairs;
  int unsigned pairs_beside_redirect;
  int unsigned retires;
  int unsigned redirects;
  int unsigned updates;

  sq_formal_ftq u_harness (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .alloc_valid_i    (alloc_valid),
      .fetch_ready_i    (fetch_ready),
      .redirect_valid_i (redirect_valid),
      .redirect_kind_i  (redirect_kind),
      .redirect_idx_i   (redirect_idx),
      .redirect_offset_i(redirect_offset),
      .redirect_taken_i (redirect_taken),
      .summary_valid_i  (summary_valid),
      .summary_idx_i    (summary_idx),
      .summary_i        (summary),
      .commit_valid_i   (commit_valid),
      .alloc_ready_o    (alloc_ready),
      .fetch_valid_o    (fetch_valid)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // A block that the back end holds and has not committed
  function automatic logic open_block(input logic [1:0] entry);
    return u_harness.live_q[entry] && u_harness.fetched_q[entry] &&
        u_harness.reported_q[entry] && !u_harness.committed_q[entry];
  endfunction

  initial begin
    int unsigned seed;
    logic [1:0] oldest;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    {alloc_valid, fetch_ready, redirect_valid, redirect_idx, redirect_offset} = '0;
    {redirect_taken, summary_valid, summary_idx, summary, commit_valid} = '0;
    redirect_kind = SqRedirMispredict;
    commits = 0;
    pairs = 0;
    pairs_beside_redirect = 0;
    retires = 0;
    redirects = 0;
    updates = 0;
    rst_n = 1'b0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n = cycle % 400 > 2;
      alloc_valid = rst_n && $urandom_range(3) != 0;
      fetch_ready = $urandom_range(3) != 0;
      oldest = u_harness.commit_q;

      // Back end: up to two commits, and a redirect to a block younger than both
      commit_valid[0] = rst_n && open_block(oldest) && $urandom_range(2) == 0;
      commit_valid[1] = commit_valid[0] && open_block(oldest + 1'b1) && $urandom_range(1) == 0;
      redirect_idx = 2'($urandom);
      redirect_valid = rst_n && open_block(redirect_idx) && $urandom_range(7) == 0 &&
          !(commit_valid[0] && redirect_idx == oldest) &&
          !(commit_valid[1] && redirect_idx == oldest + 1'b1);
      redirect_kind = sq_redir_kind_e'($urandom_range(3));
      redirect_offset = 4'($urandom);
      redirect_taken = 1'($urandom);

      // Pre-decode
      summary_idx = 2'($urandom);
      summary_valid = rst_n && !redirect_valid && u_harness.live_q[summary_idx] &&
          u_harness.fetched_q[summary_idx] && !u_harness.committed_q[summary_idx] && $urandom_range(
          1) == 0;
      summary = '0;
      summary.third = 1'($urandom);

      commits += $countones(commit_valid);
      if (commit_valid[1]) pairs++;
      if (commit_valid[1] && redirect_valid) pairs_beside_redirect++;
      if (redirect_valid) redirects++;
      #1;
      if (u_harness.update.valid) updates++;
      if (u_harness.retire_valid) retires++;
    end
    $display("FORMAL-TB ftq commits %0d (%0d pairs, %0d beside a redirect), redirects %0d,",
             commits, pairs, pairs_beside_redirect, redirects);
    $display("FORMAL-TB ftq retires %0d, updates %0d", retires, updates);
    if (commits == 0 || pairs == 0 || pairs_beside_redirect == 0 || redirects == 0 ||
        retires == 0 || updates == 0)
      $fatal(1, "FORMAL-TB ftq: stimulus too weak");
    $display("FORMAL-TB ftq PASS");
    $finish;
  end

endmodule
