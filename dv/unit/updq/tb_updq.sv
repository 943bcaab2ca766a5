// Unit testbench of the predictor update queue, with the testbench as the owning array. Like the
// BPU, the owner makes no prediction read while the queue reports an aged entry, except in the
// cycle after a redirect, and a redirect cycle makes no read.
module tb_updq;
  import sq_pkg::*;

  parameter bit Rmw = 1'b1;
  parameter int unsigned RandomCycles = 40000;

  localparam sq_cfg_t Cfg = SqLargeCfg;
  localparam int unsigned Banks = Cfg.PredBanks;
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned RowBits = 3;
  localparam int unsigned Rows = 1 << RowBits;
  localparam int unsigned DataBits = 16;
  localparam int unsigned Depth = Cfg.UpdQueueDepth;
  localparam int unsigned MaxWait = Cfg.UpdMaxWait;
  localparam int unsigned CountBits = $clog2(Depth + 1);
  // Every entry of a full queue for one row, each phase waiting its full time behind reads
  localparam int unsigned LatencyBound = Depth * (Rmw ? 2 : 1) * (MaxWait + 2) + 4;

  typedef logic [DataBits-1:0] word_t;

  // DUT
  logic clk;
  logic rst_n;
  logic push_valid;
  logic [BankBits-1:0] push_bank;
  logic [RowBits-1:0] push_row;
  word_t push_data;
  logic push_drop;
  logic pred_valid;
  logic [BankBits-1:0] pred_bank;
  logic pred_request;
  logic pred_read;
  logic redirect;
  logic after_redirect_q;
  logic aged;
  logic [Banks-1:0] issue_valid;
  logic [1:0][Banks-1:0] issue_valid_kill;
  logic [1:0] push_drop_kill;
  logic [Banks-1:0] issue_write;
  logic [Banks-1:0][RowBits-1:0] issue_row;
  word_t [Banks-1:0] issue_data;
  logic [Banks-1:0] rmw_valid;
  word_t [Banks-1:0] rmw_data;
  word_t [Banks-1:0] rmw_wdata;
  logic [CountBits-1:0] count;
  logic sweep;
  logic [RowBits-1:0] sweep_row;

  sq_pred_updq #(
      .Cfg     (Cfg),
      .RowBits (RowBits),
      .DataBits(DataBits),
      .Rmw     (Rmw)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .push_valid_i (push_valid),
      .push_bank_i  (push_bank),
      .push_row_i   (push_row),
      .push_data_i  (push_data),
      .push_drop_o  (push_drop),
      .push_drop_kill_o(push_drop_kill),
      .pred_valid_i (pred_request),
      .pred_kill_i  (redirect),
      .pred_bank_i  (pred_bank),
      .aged_o       (aged),
      .issue_valid_o(issue_valid),
      .issue_valid_kill_o(issue_valid_kill),
      .issue_write_o(issue_write),
      .issue_row_o  (issue_row),
      .issue_data_o (issue_data),
      .rmw_valid_o  (rmw_valid),
      .rmw_data_o   (rmw_data),
      .rmw_wdata_i  (rmw_wdata),
      .count_o      (count),
      .sweep_o      (sweep),
      .sweep_row_o  (sweep_row)
  );

  // The redirect kills the read late, as the back-end redirect does in the predictor
  assign pred_request = pred_valid && (!aged || after_redirect_q);
  assign pred_read = pred_request && !redirect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_redirect_q <= 1'b0;
    else after_redirect_q <= redirect;
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Owner: one word per row of each bank, read data one cycle after the read
  word_t array[Banks][Rows];
  word_t read_data_q[Banks];

  // A read-modify-write folds the update into the row, so order and count both show
  function automatic word_t fold(input word_t old, input word_t update);
    return word_t'(old * 5 + update);
  endfunction

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      rmw_wdata[bank] = fold(read_data_q[bank], rmw_data[bank]);
    end
  end

  // Model
  word_t model[Banks][Rows];
  word_t written[Banks][Rows][$];
  word_t expected[Banks][Rows][$];
  int unsigned born[int unsigned];
  int unsigned queued;
  logic [Banks-1:0] read_pending;

  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned accepted;
  int unsigned dropped;
  int unsigned retired;
  int unsigned held;
  int unsigned yielded;
  int unsigned parallel;
  int unsigned sweep_cycles;
  int unsigned next_id;
  int unsigned land_log[$];

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Checker, in the middle of every cycle
  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      queued = 0;
      read_pending = '0;
      sweep_cycles = 0;
      born.delete();
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        for (int unsigned row = 0; row < Rows; row++) begin
          model[bank][row] = '0;
          written[bank][row].delete();
          expected[bank][row].delete();
        end
      end
    end else begin
      int unsigned writes;

      // Reset sweep: every row once, in order, with nothing issued and every push dropped
      if (sweep) begin
        if (sweep_row != RowBits'(sweep_cycles)) fail("sweep row out of order");
        if (issue_valid != '0) fail("update issued during the sweep");
        if (push_valid && !push_drop) fail("push taken during the sweep");
        for (int unsigned bank = 0; bank < Banks; bank++) array[bank][sweep_row] = '0;
        sweep_cycles++;
      end else if (sweep_cycles != 0 && sweep_cycles != Rows) begin
        fail($sformatf("sweep took %0d cycles", sweep_cycles));
      end

      // Bank use: never the bank of a prediction read, which an aged update holds off instead,
      // except in the cycle after a redirect, where the aged update yields
      if (pred_read && issue_valid[pred_bank]) fail("update issued on the prediction's bank");
      if (pred_valid && !redirect && aged && !pred_read) held++;
      if (pred_read && aged) yielded++;
      if ($countones(issue_valid) > 1) parallel++;

      // Results for either value of the kill: the one taken matches the ports, and the other
      // differs only by the prediction's bank
      if (issue_valid != issue_valid_kill[redirect] || push_drop != push_drop_kill[redirect])
        fail("ports differ from the results of the kill taken");
      if ((issue_valid_kill[0] & ~issue_valid_kill[1]) != '0 ||
          ((issue_valid_kill[0] ^ issue_valid_kill[1]) & ~(Banks'(pred_request) << pred_bank)) != '0)
        fail("issue without the read differs outside the prediction's bank");

      // Reads and writes of this cycle
      writes = 0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (read_pending[bank] && !rmw_valid[bank]) fail("row read without a capture");
        if (!read_pending[bank] && rmw_valid[bank]) fail("capture without a row read");
        read_pending[bank] = 1'b0;
        if (issue_valid[bank]) begin
          if (!Rmw && !issue_write[bank]) fail("read from a plain-write queue");
          if (issue_write[bank]) begin
            int unsigned row;
            row = issue_row[bank];
            array[bank][row] = issue_data[bank];
            written[bank][row].push_back(issue_data[bank]);
            writes++;
            retired++;
            land_log.push_back(cycle);
          end else begin
            read_pending[bank] = 1'b1;
          end
        end
      end
      if (count != CountBits'(queued)) fail($sformatf("count %0d, expected %0d", count, queued));
      queued -= writes;

      // Push: dropped exactly when the queue stays full
      if (push_valid) begin
        logic full;
        full = queued == Depth;
        if (!sweep && push_drop != full) begin
          fail($sformatf("push drop %b with %0d entries left", push_drop, queued));
        end
        if (push_drop) begin
          dropped++;
        end else begin
          accepted++;
          queued++;
          born[push_data] = cycle;
          if (Rmw) begin
            model[push_bank][push_row] = fold(model[push_bank][push_row], push_data);
            expected[push_bank][push_row].push_back(model[push_bank][push_row]);
          end else begin
            expected[push_bank][push_row].push_back(push_data);
          end
        end
      end else if (push_drop) begin
        fail("drop without a push");
      end
    end
  end

  // Retire latency, from the write data back to the entry's push
  always @(negedge clk) begin
    if (rst_n && !sweep) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (issue_valid[bank] && issue_write[bank] && !Rmw) begin
          if (!born.exists(issue_data[bank])) begin
            fail($sformatf("write of unknown update %h", issue_data[bank]));
          end else begin
            if (cycle - born[issue_data[bank]] > LatencyBound) begin
              fail($sformatf(
                   "update %h took %0d cycles", issue_data[bank], cycle - born[issue_data[bank]]));
            end
            born.delete(issue_data[bank]);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (issue_valid[bank] && !issue_write[bank])
        read_data_q[bank] <= array[bank][issue_row[bank]];
      else read_data_q[bank] <= 'x;
    end
  end

  // Drivers
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic idle();
    push_valid = 1'b0;
    pred_valid = 1'b0;
    redirect   = 1'b0;
  endtask

  task automatic push(input int unsigned bank, input int unsigned row);
    push_valid = 1'b1;
    push_bank  = BankBits'(bank);
    push_row   = RowBits'(row);
    push_data  = word_t'(next_id);
    next_id++;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle();
    repeat (3) step();
    rst_n = 1'b1;
    while (sweep || cycle < 4) begin
      push(0, 0);
      step();
    end
    idle();
    if (dropped == 0) fail("no push dropped during the sweep");
  endtask

  // Every update must have landed, exactly once and in order per row
  task automatic drain_and_compare();
    idle();
    repeat (LatencyBound + 2) step();
    if (queued != 0) fail($sformatf("%0d updates never retired", queued));
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned row = 0; row < Rows; row++) begin
        if (written[bank][row] != expected[bank][row]) begin
          fail($sformatf(
               "bank %0d row %0d written %p, expected %p",
               bank,
               row,
               written[bank][row],
               expected[bank][row]
               ));
        end
        written[bank][row].delete();
        expected[bank][row].delete();
      end
    end
  endtask

  task automatic random_traffic(input int unsigned cycles, input int unsigned push_pct,
                                input int unsigned row_span, input int unsigned stuck_pct);
    int unsigned stuck_bank;
    stuck_bank = $urandom_range(Banks - 1);
    for (int unsigned i = 0; i < cycles; i++) begin
      if ($urandom_range(99) == 0) stuck_bank = $urandom_range(Banks - 1);
      idle();
      pred_valid = $urandom_range(99) < 85;
      redirect = $urandom_range(99) < 5;
      pred_bank = ($urandom_range(99) < stuck_pct) ? BankBits'(stuck_bank) :
          BankBits'($urandom_range(Banks - 1));
      if ($urandom_range(99) < push_pct)
        push($urandom_range(Banks - 1), $urandom_range(row_span - 1));
      step();
    end
    idle();
  endtask

  // Updates to rotating banks, one per cycle, while prediction reads a bank that the queue's
  // accesses of that cycle leave free: every update must be taken with no drop and no hold
  task automatic stream_test(input int unsigned blocks);
    int unsigned dropped_before;
    int unsigned held_before;
    int unsigned first;
    drain_and_compare();
    dropped_before = dropped;
    held_before = held;
    land_log.delete();
    first = cycle + 1;
    for (int unsigned block = 0; block < blocks; block++) begin
      idle();
      pred_valid = 1'b1;
      pred_bank  = BankBits'(block);
      push(block % Banks, (block / Banks) % Rows);
      step();
    end
    idle();
    drain_and_compare();
    if (dropped != dropped_before || held != held_before) begin
      fail($sformatf(
           "stream: %0d dropped, %0d predictions held", dropped - dropped_before, held - held_before
           ));
    end
    if (land_log.size() != blocks) begin
      fail($sformatf("stream: %0d of %0d updates landed", land_log.size(), blocks));
    end else begin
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

  // One update behind prediction reads of its bank every cycle holds them off once it has waited
  // MaxWait cycles from its push. A read-modify-write is still aged at its write, two cycles later.
  task automatic hold_test();
    int unsigned bank;
    int unsigned held_before;
    int unsigned first;
    drain_and_compare();
    bank = $urandom_range(Banks - 1);
    held_before = held;
    land_log.delete();
    pred_valid = 1'b1;
    pred_bank  = BankBits'(bank);
    push(bank, $urandom_range(Rows - 1));
    step();
    push_valid = 1'b0;
    first = cycle;
    repeat (LatencyBound) step();
    if (held - held_before != (Rmw ? 2 : 1)) begin
      fail($sformatf("%0d predictions held for one update", held - held_before));
    end
    if (land_log.size() != 1 || land_log[0] != first + MaxWait + (Rmw ? 3 : 1)) begin
      fail($sformatf(
           "update behind reads of its bank landed %0d cycles after its push",
           (land_log.size() > 0) ? land_log[0] - first : 0
           ));
    end
    drain_and_compare();
  endtask

  // Two updates of one bank behind prediction reads of it, with a redirect in the cycle in which
  // the first ages. The first issues in the redirect cycle. The second ages in the cycle after it,
  // yields its bank to that cycle's read, and holds the reads from the next cycle on.
  task automatic yield_test();
    int unsigned bank;
    int unsigned row;
    int unsigned held_before;
    int unsigned yielded_before;
    int unsigned first;
    drain_and_compare();
    bank = $urandom_range(Banks - 1);
    row = $urandom_range(Rows - 1);
    held_before = held;
    yielded_before = yielded;
    land_log.delete();
    pred_valid = 1'b1;
    pred_bank  = BankBits'(bank);
    push(bank, row);
    step();
    push(bank, (row + 1) % Rows);
    step();
    push_valid = 1'b0;
    first = cycle;
    for (int unsigned i = 0; i < LatencyBound; i++) begin
      redirect = cycle + 1 == first + MaxWait;
      step();
    end
    redirect = 1'b0;
    if (held - held_before != (Rmw ? 3 : 1) || yielded - yielded_before != 1) begin
      fail($sformatf(
           "%0d predictions held and %0d made past two updates",
           held - held_before,
           yielded - yielded_before
           ));
    end
    if (land_log.size() != 2 || land_log[1] != first + MaxWait + (Rmw ? 5 : 2)) begin
      fail($sformatf(
           "second update, aged after a redirect, landed %0d cycles after its push",
           (land_log.size() > 1) ? land_log[1] - first : 0
           ));
    end
    drain_and_compare();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors  = 0;
    next_id = 1;
    idle();
    do_reset();

    for (int unsigned i = 0; i < 4; i++) hold_test();
    for (int unsigned i = 0; i < 4; i++) yield_test();
    for (int unsigned i = 0; i < 4; i++) stream_test(48 + 16 * i);

    random_traffic(RandomCycles / 4, 30, 2, 20);
    drain_and_compare();
    random_traffic(RandomCycles / 4, 60, Rows, 50);
    drain_and_compare();
    random_traffic(RandomCycles / 4, 90, Rows, 90);
    drain_and_compare();
    random_traffic(RandomCycles / 4, 70, 1, 0);
    drain_and_compare();

    // Reset in mid-traffic, then traffic again
    random_traffic(300, 80, Rows, 50);
    do_reset();
    random_traffic(2000, 60, Rows, 50);
    drain_and_compare();

    $display(
        "tb_updq: rmw %0d, %0d accepted, %0d dropped, %0d retired, %0d held, %0d yielded, %0d parallel",
        Rmw, accepted, dropped, retired, held, yielded, parallel);
    if (errors != 0 || dropped == 0 || held == 0 || yielded == 0 || parallel == 0 || retired == 0)
    begin
      $error("tb_updq FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("tb_updq PASSED");
    $finish;
  end

endmodule
