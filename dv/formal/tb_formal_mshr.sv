// Random-stimulus bench of the MSHR harness, whose assertions do the checking. The bench plays
// the cache by the rules that the harness assumes, and an AXI slave with random delays.
module tb_formal_mshr;
  import sq_pkg::*;
  import sq_formal_pkg::*;

  parameter int unsigned Cycles = 20000;

  logic clk;
  logic rst_n;
  logic [MshrFreeLineBits-1:0] lookup_line;
  logic [1:0] lookup_set;
  logic [MshrFreeLineBits-1:0] probe_line;
  logic [1:0] probe_set;
  logic alloc;
  logic alloc_prefetch;
  logic [1:0] alloc_way;
  logic merge;
  logic discard;
  logic hold;
  logic redirect;
  logic ar_ready;
  logic r_valid;
  logic [AxiIdBits-1:0] r_id;
  logic [7:0] r_data;
  logic [1:0] r_resp;
  logic match;
  logic free;
  logic free_two;
  logic [1:0] free_id;
  logic probe_match;
  logic [3:0] reserved_ways;
  logic [3:0] outstanding;
  int unsigned allocs;
  int unsigned discards;
  int unsigned beats;

  sq_formal_mshr u_harness (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .lookup_line_i   (lookup_line),
      .lookup_set_i    (lookup_set),
      .probe_line_i    (probe_line),
      .probe_set_i     (probe_set),
      .alloc_i         (alloc),
      .alloc_prefetch_i(alloc_prefetch),
      .alloc_way_i     (alloc_way),
      .merge_i         (merge),
      .discard_i       (discard),
      .hold_i          (hold),
      .redirect_i      (redirect),
      .ar_ready_i      (ar_ready),
      .r_valid_i       (r_valid),
      .r_id_i          (r_id),
      .r_data_i        (r_data),
      .r_resp_i        (r_resp),
      .match_o         (match),
      .free_o          (free),
      .free_two_o      (free_two),
      .free_id_o       (free_id),
      .probe_match_o   (probe_match),
      .reserved_ways_o (reserved_ways),
      .outstanding_o   (outstanding)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int unsigned seed;
    logic [3:0] open_ways;
    logic want;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    {alloc, alloc_prefetch, alloc_way, merge, discard, hold, redirect, r_valid, r_id, r_data, r_resp} = '0;
    {lookup_line, lookup_set, probe_line, probe_set} = '0;
    ar_ready = 1'b1;
    allocs = 0;
    discards = 0;
    beats = 0;
    rst_n = 1'b0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n = cycle % 500 > 2;

      // Bus side
      ar_ready = !ar_ready || $urandom_range(1) == 0;
      hold = $urandom_range(9) == 0;
      redirect = $urandom_range(7) == 0;
      r_id = 2'($urandom);
      r_valid = rst_n && outstanding[r_id] && $urandom_range(2) != 0;
      r_data = 8'($urandom);
      r_resp = $urandom_range(19) == 0 ? 2'b10 : 2'b00;
      discard = rst_n && $urandom_range(49) == 0;

      // Cache side
      lookup_line = MshrFreeLineBits'($urandom);
      lookup_set = 2'($urandom);
      probe_line = MshrFreeLineBits'($urandom);
      probe_set = 2'($urandom);
      alloc = 1'b0;
      merge = 1'b0;
      alloc_prefetch = $urandom_range(2) == 0;
      #1;
      open_ways = ~reserved_ways;
      alloc_way = 2'($urandom);
      for (int unsigned step = 0; step < 4; step++) begin
        if (!open_ways[alloc_way]) alloc_way = alloc_way + 1'b1;
      end
      want = rst_n && !discard && $urandom_range(2) == 0 && open_ways != '0;
      if (alloc_prefetch) begin
        alloc = want && free_two && !probe_match;
      end else begin
        alloc = want && free && !match;
        merge = rst_n && !alloc && match && $urandom_range(1) == 0;
      end
      if (alloc) allocs++;
      if (discard) discards++;
      if (r_valid && !hold) beats++;
    end
    $display("FORMAL-TB mshr allocations %0d, fence.i %0d, beats %0d", allocs, discards, beats);
    if (allocs == 0 || discards == 0 || beats == 0) $fatal(1, "FORMAL-TB mshr: stimulus too weak");
    $display("FORMAL-TB mshr PASS");
    $finish;
  end

endmodule
