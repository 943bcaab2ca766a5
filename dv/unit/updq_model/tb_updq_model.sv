// Cycle-level model of the predictor update queue, compared with sq_pred_updq under random pushes
// and prediction reads, then under one push per cycle to rotating banks. Like the BPU, the stimulus
// makes no prediction read while the queue reports an aged entry.
module tb;
  import sq_pkg::*;

  parameter bit Small = 1'b0;
  parameter bit Rmw = 1'b1;
  parameter int unsigned Cycles = 40000;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int unsigned Banks = Cfg.PredBanks;
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned Depth = Cfg.UpdQueueDepth;
  localparam int unsigned MaxWait = Cfg.UpdMaxWait;
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned RowBits = 4;
  localparam int unsigned DataBits = 32;
  localparam int unsigned Rows = 1 << RowBits;
  localparam logic [DataBits-1:0] Modify = 32'h5a5a_0f0f;

  typedef enum int {
    Waiting,
    ReadIssued,
    DataReturned,
    Modified
  } phase_e;

  typedef struct {
    int bank;
    int row;
    logic [DataBits-1:0] data;
    int wait_cycles;
    phase_e phase;
  } entry_t;

  logic clk;
  logic rst_n;
  logic push_valid;
  logic [BankBits-1:0] push_bank;
  logic [RowBits-1:0] push_row;
  logic [DataBits-1:0] push_data;
  logic push_drop;
  logic pred_valid;
  logic pred_killed;
  logic [BankBits-1:0] pred_bank;
  logic aged;
  logic [Banks-1:0] issue_valid;
  logic [Banks-1:0] issue_write;
  logic [Banks-1:0][RowBits-1:0] issue_row;
  logic [Banks-1:0][DataBits-1:0] issue_data;
  logic [Banks-1:0] rmw_valid;
  logic [Banks-1:0][DataBits-1:0] rmw_data;
  logic [Banks-1:0][DataBits-1:0] rmw_wdata;
  logic [CountBits-1:0] count;
  logic sweep;
  logic [RowBits-1:0] sweep_row;

  sq_pred_updq #(
      .Cfg     (Cfg),
      .RowBits (RowBits),
      .DataBits(DataBits),
      .Rmw     (Rmw)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .push_valid_i (push_valid),
      .push_bank_i  (push_bank),
      .push_row_i   (push_row),
      .push_data_i  (push_data),
      .push_drop_o  (push_drop),
      .pred_valid_i (pred_valid || pred_killed),
      .pred_kill_i  (pred_killed && !pred_valid),
      .pred_bank_i  (pred_bank),
      .aged_o       (aged),
      .issue_valid_o(issue_valid),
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

  // The owner modifies the row it read by a fixed pattern
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) rmw_wdata[bank] = rmw_data[bank] ^ Modify;
  end

  entry_t queue[$];
  int errors;
  int drops_seen;
  int drops_expected;
  int retired;
  int holds;
  int throughput_drops;
  bit sweeping;
  int sweep_next;
  bit throughput_phase;

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("UPDQ-MODEL ERROR at %0t: %s", $time, message);
  endfunction

  // Entry eligible for its bank: no older entry for the same row, and its data not in flight
  function automatic bit eligible(int position);
    if (queue[position].phase inside {ReadIssued, DataReturned}) return 0;
    for (int older = 0; older < position; older++) begin
      if (queue[older].bank == queue[position].bank && queue[older].row == queue[position].row)
        return 0;
    end
    return 1;
  endfunction

  // One cycle of the model against the design's outputs of that cycle
  function automatic void step();
    int pick[Banks];
    bit expect_aged = 0;
    bit full;
    bit expect_drop;
    int remove[$];

    // Data of the rows read last cycle
    for (int bank = 0; bank < Banks; bank++) begin
      int reader = -1;
      foreach (queue[i]) if (queue[i].bank == bank && queue[i].phase == ReadIssued) reader = i;
      if (rmw_valid[bank] !== (reader >= 0)) begin
        error($sformatf("bank %0d rmw_valid %b, expected %0d", bank, rmw_valid[bank], reader >= 0));
      end
      if (reader >= 0) begin
        if (rmw_data[bank] !== queue[reader].data)
          error($sformatf(
                "bank %0d rmw_data %h, expected %h", bank, rmw_data[bank], queue[reader].data));
        queue[reader].data  = queue[reader].data ^ Modify;
        queue[reader].phase = DataReturned;
      end
    end

    // An entry is aged once it has spent MaxWait cycles in the queue, reads included
    foreach (queue[i]) begin
      if (eligible(i) && queue[i].wait_cycles >= int'(MaxWait)) expect_aged = 1;
    end
    if (aged !== expect_aged) error($sformatf("aged %b, expected %0d", aged, expect_aged));
    if (expect_aged) holds++;

    // Each bank takes its oldest entry when prediction leaves it free
    for (int bank = 0; bank < Banks; bank++) begin
      int oldest = -1;
      foreach (queue[i]) begin
        if (queue[i].bank != bank || !eligible(i)) continue;
        if (oldest < 0) oldest = i;
      end
      pick[bank] = -1;
      if (!(pred_valid && pred_bank == bank)) pick[bank] = oldest;
    end

    if (!sweeping) begin
      for (int bank = 0; bank < Banks; bank++) begin
        bit expect_valid = pick[bank] >= 0;
        if (issue_valid[bank] !== expect_valid) begin
          error($sformatf(
                "bank %0d issue_valid %b, expected %0d (queue %0d, prediction %0d on %0d)",
                bank,
                issue_valid[bank],
                expect_valid,
                queue.size(),
                pred_valid,
                pred_bank
                ));
        end else if (expect_valid) begin
          entry_t entry = queue[pick[bank]];
          bit write = !Rmw || entry.phase == Modified;
          if (issue_write[bank] !== write || issue_row[bank] !== RowBits'(entry.row) ||
              (write && issue_data[bank] !== entry.data)) begin
            error($sformatf(
                  "bank %0d issue write %b row %0d data %h, expected %0d %0d %h",
                  bank,
                  issue_write[bank],
                  issue_row[bank],
                  issue_data[bank],
                  write,
                  entry.row,
                  entry.data
                  ));
          end
          if (write) remove.push_back(pick[bank]);
          else queue[pick[bank]].phase = ReadIssued;
        end
      end
    end

    if (count !== CountBits'(queue.size()))
      error($sformatf("count %0d, expected %0d", count, queue.size()));

    // Retire, age, then take the push
    remove.sort();
    for (int i = remove.size() - 1; i >= 0; i--) begin
      queue.delete(remove[i]);
      retired++;
    end
    // A slot freed in this cycle takes the push
    full = queue.size() >= Depth;
    foreach (queue[i]) begin
      queue[i].wait_cycles++;
      if (queue[i].phase == DataReturned) queue[i].phase = Modified;
    end
    expect_drop = push_valid && (sweeping || full);
    if (push_valid && push_drop !== expect_drop) begin
      error($sformatf(
            "push_drop %b, expected %0d (queue %0d, sweep %0d)",
            push_drop,
            expect_drop,
            queue.size(),
            sweeping
            ));
    end
    if (!push_valid && push_drop) error("push_drop without a push");
    if (push_valid && push_drop) drops_seen++;
    if (expect_drop) begin
      drops_expected++;
      if (throughput_phase && !sweeping) throughput_drops++;
    end else if (push_valid) begin
      entry_t entry;
      entry.bank = int'(push_bank);
      entry.row = int'(push_row);
      entry.data = push_data;
      entry.wait_cycles = 0;
      entry.phase = Waiting;
      queue.push_back(entry);
    end
  endfunction

  // The sweep walks every row once, from the first cycle after reset
  function automatic void sweep_step();
    if (sweeping) begin
      if (!sweep || sweep_row !== RowBits'(sweep_next)) begin
        error($sformatf("sweep %b row %0d, expected row %0d", sweep, sweep_row, sweep_next));
      end
      if (sweep_next == Rows - 1) sweeping = 0;
      sweep_next++;
    end else if (sweep) begin
      error("sweep after it ended");
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors = 0;
    push_valid = 0;
    push_bank = '0;
    push_row = '0;
    push_data = '0;
    pred_valid = 0;
    pred_killed = 0;
    pred_bank = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    sweeping = 1;
    sweep_next = 0;
    throughput_phase = 0;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      int load;
      load = (cycle / 2000) % 4;
      throughput_phase = cycle >= Cycles / 2 && cycle < Cycles / 2 + 4000;
      if (throughput_phase) begin
        push_valid = 1;
        push_bank  = BankBits'(cycle);
        pred_valid = 1;
        pred_bank  = BankBits'(cycle + 2);
      end else begin
        push_valid = $urandom_range(0, 99) < 20 + 25 * load;
        push_bank  = BankBits'($urandom_range(0, Banks - 1));
        pred_valid = $urandom_range(0, 99) < 50 + 15 * load;
        pred_bank  = (load == 3) ? BankBits'(0) : BankBits'($urandom_range(0, Banks - 1));
      end
      push_row  = RowBits'($urandom_range(0, (load == 2) ? 1 : Rows - 1));
      push_data = DataBits'($urandom());
      // The owner holds its prediction read while an entry is aged. A request that a late
      // redirect kills makes no read.
      if (aged) pred_valid = 0;
      pred_killed = $urandom_range(0, 99) < 10;
      #1;
      // The step first, so that it still sees the last cycle of the sweep as one
      step();
      sweep_step();
      @(posedge clk);
      #1;
    end

    if (holds == 0) error("no entry aged");
    if (drops_expected == 0) error("the queue was never full");
    if (throughput_drops != 0)
      error($sformatf("%0d drops with one push per cycle to rotating banks", throughput_drops));
    $display("UPDQ-MODEL: Rmw %0d: %0d retired, %0d drops (%0d expected), %0d holds, %0d errors",
             Rmw, retired, drops_seen, drops_expected, holds, errors);
    if (errors != 0) $fatal(1, "UPDQ-MODEL: FAIL");
    $display("UPDQ-MODEL: PASS");
    $finish;
  end

endmodule
