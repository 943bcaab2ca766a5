// Self-test of the history and return-stack checkers on the history and stack units alone. A
// random block stream follows a committed path of branch outcomes and leaves it on wrong paths,
// and restores go back to recent blocks with their right bits, as the FTQ would send them.
module tb;
  import sq_pkg::*;
  import sq_tb_pkg::*;

  parameter bit Small = 1'b0;
  parameter int unsigned Blocks = 30000;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int unsigned Indices = Cfg.FtqEntries;
  localparam int unsigned PathBits = 2 * Blocks + 16;

  typedef struct {
    int idx;
    int position;
    sq_hist_cp_t hist;
    sq_ras_cp_t ras;
  } block_t;

  logic clk;
  logic rst_n;
  sq_hist_cp_t hist_cur;
  logic s0_fire;
  sq_hist_bits_t s0_bits;
  sq_ras_act_t s0_act;
  sq_ftq_idx_t s0_idx;
  logic restore;
  sq_hist_cp_t restore_hist;
  sq_hist_bits_t restore_bits;
  sq_ras_cp_t restore_ras;
  sq_ras_act_t restore_act;
  sq_ftq_idx_t restore_idx;
  logic ras_top_valid;
  sq_vaddr_t ras_top;
  sq_ras_cp_t ras_cur;

  sq_hist #(
      .Cfg(Cfg)
  ) u_hist (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cur_o         (hist_cur),
      .s0_fire_i     (s0_fire),
      .s0_bits_i     (s0_bits),
      .restore_i     (restore),
      .restore_cp_i  (restore_hist),
      .restore_bits_i(restore_bits),
      .cancel_i      (1'b0)
  );

  sq_ras #(
      .Cfg(Cfg)
  ) u_ras (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .top_valid_o  (ras_top_valid),
      .top_o        (ras_top),
      .cur_o        (ras_cur),
      .s0_fire_i    (s0_fire),
      .s0_act_i     (s0_act),
      .restore_i    (restore),
      .restore_cp_i (restore_ras),
      .restore_act_i(restore_act),
      .cancel_i     (1'b0)
  );

  sq_tb_hist_check #(
      .Cfg(Cfg)
  ) u_hist_check (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cur_o         (hist_cur),
      .restore_i     (restore),
      .restore_cp_i  (restore_hist),
      .restore_bits_i(restore_bits)
  );

  sq_tb_ras_check #(
      .Cfg         (Cfg),
      .FromRedirect(1'b0)
  ) u_ras_check (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cur_o        (ras_cur),
      .top_valid_o  (ras_top_valid),
      .top_o        (ras_top),
      .s0_fire_i    (s0_fire),
      .s0_act_i     (s0_act),
      .s0_idx_i     (s0_idx),
      .restore_i    (restore),
      .restore_act_i(restore_act),
      .restore_idx_i(restore_idx),
      .redirect_i   ('0),
      .entries_i    (u_ras.entry_q),
      .ptr_i        (RasPtrBits'(u_ras.ptr_q)),
      .depth_i      ((RasPtrBits + 1)'(u_ras.depth_q))
  );

  block_t live[$];
  int position;
  bit on_path;
  int next_idx;
  int fired_checks;
  int deepest;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Phases that push more than they pop fill the stack and wrap it
  function automatic sq_ras_act_t random_act(bit deep);
    sq_ras_act_t act;
    int pick = $urandom_range(0, 9);
    if (deep)
      act.op = (pick < 3) ? SqRasNone : (pick < 7) ? SqRasPush : (pick < 9) ? SqRasPop :
        SqRasPopPush;
    else
      act.op = (pick < 4) ? SqRasNone : (pick < 6) ? SqRasPush : (pick < 9) ? SqRasPop :
        SqRasPopPush;
    act.push = (VaddrBits - 1)'({$urandom(), $urandom()});
    return act;
  endfunction

  // Bits of the committed path from position, count of them
  function automatic sq_hist_bits_t path_bits(int from, int count);
    sq_hist_bits_t bits;
    bits.count = 2'(count);
    bits.bits  = '0;
    for (int i = 0; i < count; i++) bits.bits[i] = sq_tb_pred_pkg::cond_bits[from+i];
    return bits;
  endfunction

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    knobs = new();
    error_count = 0;

    // The committed path: one instruction per outcome bit
    for (int i = 0; i < PathBits; i++) begin
      sq_tb_pred_pkg::cond_before.push_back(i);
      sq_tb_pred_pkg::cond_bits.push_back($urandom_range(0, 1));
    end
    sq_tb_pred_pkg::cond_before.push_back(PathBits);

    s0_fire = 0;
    s0_bits = '0;
    s0_act = '0;
    s0_idx = '0;
    restore = 0;
    restore_hist = '0;
    restore_bits = '0;
    restore_ras = '0;
    restore_act = '0;
    restore_idx = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    position = 0;
    on_path  = 1;
    next_idx = 0;

    for (int block = 0; block < Blocks; block++) begin
      block_t entry;
      int count;
      @(posedge clk);
      #1;
      restore = 0;
      s0_fire = $urandom_range(0, 9) < 8;

      // Restore to a recent block that was on the committed path, with its right bits
      if (live.size() > 0 && $urandom_range(0, 9) == 0) begin
        int pick;
        pick = $urandom_range(0, live.size() - 1);
        while (live[pick].position < 0 && pick > 0) pick--;
        if (live[pick].position >= 0) begin
          count = $urandom_range(0, 2);
          restore = 1;
          restore_idx = sq_ftq_idx_t'(live[pick].idx);
          restore_hist = live[pick].hist;
          restore_ras = live[pick].ras;
          restore_bits = path_bits(live[pick].position, count);
          restore_act = random_act((block / 3000) % 2 == 1);
          position = live[pick].position + count;
          on_path = 1;
          next_idx = (live[pick].idx + 1) % Indices;
          while (live.size() > pick + 1) void'(live.pop_back());
          sq_tb_pred_pkg::redirect_sampled(position);
        end
      end

      // The S0 block stays on the path or leaves it with wrong bits
      count = $urandom_range(0, 2);
      s0_bits = on_path ? path_bits(position, count) : sq_hist_bits_t'({2'(count), 2'($urandom())});
      if (on_path && count > 0 && $urandom_range(0, 9) == 0) s0_bits.bits[count-1] ^= 1'b1;
      s0_act = random_act((block / 3000) % 2 == 1);
      s0_idx = sq_ftq_idx_t'(next_idx);
      #1;
      if (int'(ras_cur.depth) > deepest) deepest = int'(ras_cur.depth);
      if (s0_fire) begin
        if (on_path && !restore) begin
          if (hist_cur !== sq_tb_pred_pkg::hist_expect(Cfg, position)) begin
            sq_tb_error($sformatf(
                        "history before block %0d differs:%s",
                        block,
                        sq_tb_pred_pkg::hist_diff(
                            Cfg, hist_cur, sq_tb_pred_pkg::hist_expect(Cfg, position)
                        )
                        ));
          end
          fired_checks++;
        end
        entry.idx = next_idx;
        entry.position = on_path ? position : -1;
        entry.hist = hist_cur;
        entry.ras = ras_cur;
        live.push_back(entry);
        if (live.size() > Indices - 2) void'(live.pop_front());
        next_idx = (next_idx + 1) % Indices;
        if (on_path && s0_bits == path_bits(position, int'(s0_bits.count)))
          position += int'(s0_bits.count);
        else on_path = 0;
      end
    end
    @(posedge clk);
    #1;
    restore = 0;
    s0_fire = 0;
    repeat (3) @(posedge clk);

    $display(
        "PRED-CHECK: %0d restores, %0d return-stack repairs, %0d checkpoints on the path, %s %0d",
        sq_tb_pred_pkg::restores_checked, sq_tb_pred_pkg::ras_repairs_checked, fired_checks,
        "deepest stack", deepest);
    if (deepest != int'(Cfg.RasEntries)) sq_tb_error("the return stack never filled");
    if (sq_tb_pred_pkg::restores_checked == 0 || sq_tb_pred_pkg::ras_repairs_checked == 0 ||
        fired_checks == 0)
      sq_tb_error("a check never ran");
    if (error_count != 0) $fatal(1, "PRED-CHECK: FAIL with %0d errors", error_count);
    $display("PRED-CHECK: PASS");
    $finish;
  end

endmodule
