// BPU unit testbench.
// The BPU runs against stand-in arrays and an FTQ stand-in. A scoreboard follows every block from
// S0 to S2 and checks the final prediction against a reference model, the override rule, the
// redirect ranking and the next S0 PC. Directed phases then check the cycle counts.
module tb;
  import sq_pkg::*;
  import tb_bpu_pkg::*;

`ifdef SQ_SMALL
  localparam sq_cfg_t Cfg = SqSmallCfg;
`else
  localparam sq_cfg_t Cfg = SqLargeCfg;
`endif
  localparam int unsigned FetchBytes = Cfg.FetchBytes;
  localparam int unsigned Halfwords = FetchBytes / 2;
  localparam int unsigned FtqEntries = Cfg.FtqEntries;

  // Loop of the directed phases: A -> B -> C -> D (cut after two branches) -> rest of D -> A
  localparam sq_vaddr_t PcA = 48'h0000_8000_1000;
  localparam sq_vaddr_t PcB = 48'h0000_8000_2044;
  localparam sq_vaddr_t PcC = 48'h0000_8000_3000;
  localparam sq_vaddr_t PcD = 48'h0000_8000_0fe0;
  localparam sq_vaddr_t PcE = PcA + FetchBytes;
  localparam sq_vaddr_t PcF = (PcB & ~sq_vaddr_t'(FetchBytes - 1)) + FetchBytes;
  localparam sq_vaddr_t RandomBase = 48'h0000_0020_0000;

  logic clk;
  logic rst_n;
  sq_vaddr_t boot_pc;
  logic be_valid;
  sq_be_redirect_t be_redirect;
  sq_pd_redirect_t pd_redirect;
  sq_redirect_t redirect;
  logic alloc_valid;
  sq_vaddr_t alloc_pc;
  sq_vaddr_t alloc_next_pc;
  sq_pred_t alloc_pred;
  logic alloc_ready;
  sq_ftq_idx_t alloc_idx;
  logic s2_valid;
  sq_ftq_idx_t s2_idx;
  sq_pred_t s2_pred;
  sq_pred_meta_t s2_meta;
  sq_pred_update_t update;
  logic ubtb_enable;
  logic btb_enable;
  logic bim_enable;
  logic tage_enable;
  logic ras_enable;
  logic ind_enable;
  logic update_drop;
  logic restore_valid;
  logic restore_from_s2;
  sq_hist_cp_t restore_hist;
  sq_ras_cp_t restore_ras;
  sq_hist_bits_t restore_bits;
  sq_ras_act_t restore_act;
  logic sc_enable;
  logic loop_enable;
  logic ftq_phase;
  sq_ftq_ptr_t restore_due_ptr;
  sq_ftq_ptr_t restore_ptr;
  sq_loop_meta_t restore_loop;
  logic retire_valid;
  sq_ftq_ptr_t retire_ptr;
  logic [1:0] sc_invert_right;
  logic [1:0] sc_invert_wrong;
  logic [1:0] loop_right;
  logic [1:0] loop_wrong;
  logic [1:0] loop_lost;
  logic [LoopEntryBits:0] loop_desync;

  sq_bpu #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .boot_pc_i          (boot_pc),
      .be_redirect_valid_i(be_valid),
      .be_redirect_i      (be_redirect),
      .pd_redirect_i      (pd_redirect),
      .redirect_o         (redirect),
      .alloc_valid_o      (alloc_valid),
      .alloc_pc_o         (alloc_pc),
      .alloc_next_pc_o    (alloc_next_pc),
      .alloc_pred_o       (alloc_pred),
      .alloc_ready_i      (alloc_ready),
      .alloc_idx_i        (alloc_idx),
      .alloc_phase_i      (ftq_phase),
      .s2_valid_o         (s2_valid),
      .s2_idx_o           (s2_idx),
      .s2_pred_o          (s2_pred),
      .s2_meta_o          (s2_meta),
      .restore_valid_i    (restore_valid),
      .restore_from_s2_i  (restore_from_s2),
      .restore_hist_i     (restore_hist),
      .restore_ras_i      (restore_ras),
      .restore_bits_i     (restore_bits),
      .restore_act_i      (restore_act),
      .restore_ptr_i      (restore_ptr),
      .restore_loop_i     (restore_loop),
      .restore_pc_i       ('0),
      .restore_end_i      (sq_hw_t'(Halfwords - 1)),
      .restore_taken_i    (1'b0),
      .restore_empty_i    (1'b0),
      .update_i           (update),
      .retire_valid_i     (retire_valid),
      .retire_ptr_i       (retire_ptr),
      .ubtb_enable_i      (ubtb_enable),
      .btb_enable_i       (btb_enable),
      .bim_enable_i       (bim_enable),
      .tage_enable_i      (tage_enable),
      .ras_enable_i       (ras_enable),
      .ind_enable_i       (ind_enable),
      .sc_enable_i        (sc_enable),
      .loop_enable_i      (loop_enable),
      .update_drop_o      (update_drop),
      .sc_invert_right_o  (sc_invert_right),
      .sc_invert_wrong_o  (sc_invert_wrong),
      .loop_right_o       (loop_right),
      .loop_wrong_o       (loop_wrong),
      .loop_lost_o        (loop_lost),
      .loop_desync_o      (loop_desync)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Checks
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb: %s", what);
    end
  endfunction

  // FTQ stand-in: always a free entry unless the test stalls it
  sq_ftq_idx_t ftq_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ftq_idx <= '0;
    else if (redirect.valid) ftq_idx <= sq_ftq_next(redirect.ftq_idx, FtqEntries);
    else if (alloc_valid && alloc_ready) ftq_idx <= sq_ftq_next(ftq_idx, FtqEntries);
  end

  assign alloc_idx = ftq_idx;

  // Wrap bit of the stand-in's pointer. A redirect names a block of the current lap when its
  // index is below the pointer, else one of the lap before.
  function automatic logic phase_of(input sq_ftq_idx_t idx);
    return (idx < ftq_idx) ? ftq_phase : !ftq_phase;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ftq_phase <= 1'b0;
    end else if (redirect.valid) begin
      ftq_phase <= phase_of(redirect.ftq_idx) ^
          (redirect.ftq_idx == sq_ftq_idx_t'(FtqEntries - 1));
    end else if (alloc_valid && alloc_ready && ftq_idx == sq_ftq_idx_t'(FtqEntries - 1)) begin
      ftq_phase <= !ftq_phase;
    end
  end

  // Blocks retire in order a whole queue behind the allocation pointer, so that no redirect names
  // a retired block, and one more retires with every commit update while the gap allows it
  sq_ftq_ptr_t retire_next;
  int unsigned retire_gap;

  always_comb begin
    retire_gap = int'(ftq_idx) - int'(retire_next.idx);
    if (ftq_phase != retire_next.phase) retire_gap += FtqEntries;
    retire_valid = rst_n && ((retire_gap >= FtqEntries) || (update.valid && retire_gap > 0));
    retire_ptr = retire_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_next <= '{phase: 1'b1, idx: '0};
    end else if (retire_valid) begin
      retire_next.idx <= sq_ftq_next(retire_next.idx, FtqEntries);
      if (retire_next.idx == sq_ftq_idx_t'(FtqEntries - 1)) retire_next.phase <= !retire_next.phase;
    end
  end

  always_ff @(posedge clk) begin
    if (redirect.valid) restore_due_ptr <= '{phase: phase_of(redirect.ftq_idx), idx: redirect.ftq_idx};
  end

  // Loop metadata of every block, as the FTQ keeps it for a restore
  sq_loop_meta_t loop_meta_mem[FtqEntries];

  always_ff @(posedge clk) begin
    if (s2_valid) loop_meta_mem[s2_idx] <= s2_meta.loop;
  end

  // Scoreboard of fired blocks
  typedef struct {
    sq_vaddr_t pc;
    sq_pred_t s0_pred;
    sq_vaddr_t s0_next;
    sq_pred_t ref_pred;
    sq_vaddr_t ref_next;
    logic ref_hit;
    logic [1:0] ref_way;
    sq_bim_meta_t ref_bim;
    logic ubtb_hit;
    int unsigned fire_cycle;
    bit fired;
    longint unsigned serial;
    path_t path;
    ras_model_t ras;
    sq_hist_cp_t hist_cp;
    sq_ras_cp_t ras_cp;
    sq_tage_meta_t tage_meta;
    sq_ind_meta_t ind_meta;
    bit tage_on;
    bit ind_on;
  } block_t;

  block_t blocks[64];
  int unsigned cycle;
  sq_vaddr_t expect_pc;
  bit s1_busy;
  sq_ftq_idx_t s1_idx_shadow;
  bit s2_busy;
  sq_ftq_idx_t s2_idx_shadow;
  sq_ftq_idx_t last_fired_idx;
  int unsigned fires;
  int unsigned overrides;
  int unsigned last_override_cycle;
  sq_vaddr_t last_override_target;
  sq_pred_t last_override_s0;
  int unsigned last_fire_cycle;
  sq_vaddr_t last_fire_pc;
  int unsigned first_fire_cycle;
  sq_redirect_t expected;
  bit arrays_ok;
  logic expect_override;
  logic expect_s2_valid;
  bit trace;

  initial trace = $test$plusargs("trace");

  // Speculative history and return stack along S0's path, with the restores of the BPU
  longint unsigned fire_serial;
  path_t path;
  ras_model_t ras;
  bit restore_due;
  sq_ftq_idx_t restore_due_idx;
  bit restore_due_s2;
  sq_hist_bits_t restore_due_bits;
  sq_ras_act_t restore_due_act;

  // Scenario counters
  int unsigned n_restores;
  int unsigned n_restores_s2;
  int unsigned n_restore_fires;
  int unsigned n_ras_returns;
  int unsigned n_aged_after_redirect;
  int unsigned n_aged_next_block;
  logic redirect_prev;
  logic be_redirect_prev;
  logic be_next_block;
  logic aged_hold;
  int unsigned n_ind_targets;
  int unsigned n_tage_flips;
  int unsigned n_hist_checks;

  function automatic sq_hist_bits_t random_bits();
    sq_hist_bits_t bits;
    bits.count = 2'($urandom_range(2));
    bits.bits  = 2'($urandom);
    if (bits.count < 2) bits.bits[1] = 1'b0;
    if (bits.count < 1) bits.bits[0] = 1'b0;
    return bits;
  endfunction

  // FTQ stand-in: a back-end or pre-decode redirect restores one cycle later
  always @(negedge clk) begin
    restore_valid = restore_due && rst_n;
    restore_from_s2 = restore_due_s2;
    restore_hist = restore_due_s2 ? sq_hist_cp_t'({$urandom, $urandom}) :
        blocks[restore_due_idx].hist_cp;
    restore_ras = restore_due_s2 ? sq_ras_cp_t'({$urandom, $urandom}) :
        blocks[restore_due_idx].ras_cp;
    restore_bits = restore_due_bits;
    restore_act = restore_due_act;
    restore_loop = restore_due_s2 ? '0 : loop_meta_mem[restore_due_idx];
    restore_ptr = restore_due_ptr;
  end

  // Index of the block a given number of allocations back
  function automatic sq_ftq_idx_t idx_back(input sq_ftq_idx_t idx, input int unsigned back);
    return sq_ftq_idx_t'((int'(idx) + FtqEntries - int'(back)) % FtqEntries);
  endfunction

  function automatic sq_vaddr_t fall_through(input sq_vaddr_t pc, input sq_hw_t end_offset);
    return packet_base(pc, FetchBytes) + 2 * (sq_vaddr_t'(end_offset) + 1);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!alloc_valid && !s2_valid && !redirect.valid, "BPU offers a block during reset");
      cycle = 0;
      s1_busy = 1'b0;
      s2_busy = 1'b0;
      first_fire_cycle = 0;
      path.bits.delete();
      path.total = 0;
      ras.ptr = 0;
      ras.depth = 0;
      restore_due = 1'b0;
      restore_due_s2 = 1'b0;
      redirect_prev = 1'b0;
      be_redirect_prev = 1'b0;
      be_next_block = 1'b0;
      foreach (blocks[i]) blocks[i].fired = 1'b0;
    end else begin
      cycle++;
      // The boot PC is sampled in the first cycle after reset, and S0 offers nothing then
      if (cycle == 1) begin
        expect_pc = boot_pc;
        check(!alloc_valid, "S0 offers a block in the first cycle after reset");
      end

      // Restore from the FTQ stand-in, due in this cycle
      if (restore_valid) begin
        path = blocks[restore_due_idx].path;
        path_add(path, restore_bits);
        ras_restore(ras, Cfg.RasEntries, ras_cp(blocks[restore_due_idx].ras), restore_act);
        n_restores++;
        if (restore_from_s2) n_restores_s2++;
        if (alloc_valid && alloc_ready) n_restore_fires++;
      end
      restore_due = 1'b0;
      restore_due_s2 = 1'b0;
      if (trace) begin
        $display("tb: cycle %0d fire %b pc %h pred %p next %h redirect %p s2 %b/%0d upd %b", cycle,
                 alloc_valid && alloc_ready, alloc_pc, alloc_pred, alloc_next_pc, redirect,
                 s2_valid, s2_idx, update.valid);
      end

      // S0 offers a block in every cycle without a redirect or an aged update, from the second
      // cycle after reset. An aged update never holds the cycle after a redirect, nor the second
      // cycle after a back-end redirect, in which the block after the target is in S0.
      aged_hold = any_aged() && !redirect_prev && !be_next_block;
      check(alloc_valid == (cycle > 1 && !redirect.valid && !aged_hold),
            "S0 valid differs from no redirect and no aged update");
      if (redirect_prev && any_aged() && !redirect.valid) n_aged_after_redirect++;
      if (be_next_block && !redirect_prev && any_aged() && !redirect.valid) n_aged_next_block++;
      redirect_prev = redirect.valid;
      be_next_block = be_redirect_prev;
      be_redirect_prev = redirect.valid && redirect.src == SqSrcBackend;
      if (alloc_valid) begin
        check(alloc_pc == expect_pc, $sformatf("S0 PC %h, expected %h", alloc_pc, expect_pc));
        check(!alloc_pred.taken ? alloc_next_pc == fall_through(alloc_pc, alloc_pred.end_offset
              ) : 1'b1, "S0 fall-through next PC");
        if (alloc_pred.taken && ras_enable && ras.depth > 0 &&
            (pred_act(alloc_pc, FetchBytes, alloc_pred).op inside {SqRasPop, SqRasPopPush})) begin
          check(alloc_next_pc == {ras.entry[ras.ptr], 1'b0}, $sformatf(
                "S0 return to %h, expected the stack's top %h", alloc_next_pc,
                {ras.entry[ras.ptr], 1'b0}));
          n_ras_returns++;
        end
      end

      // Arrays are read only for a block that moves to S1
      check((dut.u_btb.req_valid_i && !dut.u_btb.req_kill_i) == (alloc_valid && alloc_ready) &&
            (dut.u_bim.req_valid_i && !dut.u_bim.req_kill_i) == (alloc_valid && alloc_ready) &&
            (dut.u_tage.req_valid_i && !dut.u_tage.req_kill_i) == (alloc_valid && alloc_ready) &&
            (dut.u_sc.req_valid_i && !dut.u_sc.req_kill_i) == (alloc_valid && alloc_ready) &&
            (dut.u_ind.req_valid_i && !dut.u_ind.req_kill_i) == (alloc_valid && alloc_ready),
            "an array read without a block moving to S1");

      // Expected redirect: back end, then pre-decode, then the override of the S2 block
      expect_override = s2_busy &&
          ((compared(blocks[s2_idx_shadow].ref_pred) != compared(blocks[s2_idx_shadow].s0_pred)) ||
           (blocks[s2_idx_shadow].ref_next != blocks[s2_idx_shadow].s0_next));
      expected = '0;
      if (be_valid) begin
        expected = '{
            valid: 1'b1,
            src: SqSrcBackend,
            kind: be_redirect.kind,
            ftq_idx: be_redirect.ftq_idx,
            offset: be_redirect.offset,
            taken: be_redirect.taken,
            target: be_redirect.target,
            keep: 1'b0
        };
      end else if (pd_redirect.valid) begin
        expected = '{
            valid: 1'b1,
            src: SqSrcPredecode,
            kind: SqRedirMispredict,
            ftq_idx: pd_redirect.ftq_idx,
            offset: sq_offset_t'(pd_redirect.end_offset),
            taken: pd_redirect.taken,
            target: pd_redirect.target,
            keep: 1'b0
        };
      end else if (expect_override) begin
        expected = '{
            valid: 1'b1,
            src: SqSrcOverride,
            kind: SqRedirMispredict,
            ftq_idx: s2_idx_shadow,
            offset: sq_offset_t'(blocks[s2_idx_shadow].ref_pred.end_offset),
            taken: blocks[s2_idx_shadow].ref_pred.taken,
            target: blocks[s2_idx_shadow].ref_next,
            keep: 1'b0
        };
      end
      check(redirect.valid == expected.valid, $sformatf(
            "redirect valid %b, expected %b (cycle %0d)", redirect.valid, expected.valid, cycle));
      if (expected.valid && redirect.valid) begin
        check(redirect == expected, $sformatf("redirect %p, expected %p", redirect, expected));
      end
      if (redirect.valid && redirect.src == SqSrcOverride) begin
        check(cycle == blocks[s2_idx_shadow].fire_cycle + 2, "override not two cycles after S0");
        overrides++;
        last_override_cycle = cycle;
        last_override_target = redirect.target;
        last_override_s0 = blocks[s2_idx_shadow].s0_pred;
      end

      // S2 output of the block in S2, unless a redirect naming an older block squashes it
      expect_s2_valid = s2_busy && (!redirect.valid || redirect.ftq_idx == s2_idx_shadow);
      check(s2_valid == expect_s2_valid, $sformatf(
            "S2 valid %b, expected %b (cycle %0d)", s2_valid, expect_s2_valid, cycle));
      if (s2_valid && expect_s2_valid) begin
        check(s2_idx == s2_idx_shadow, "S2 index");
        check(s2_pred == blocks[s2_idx_shadow].ref_pred, $sformatf(
              "S2 prediction %p for PC %h, expected %p",
              s2_pred,
              blocks[s2_idx_shadow].pc,
              blocks[s2_idx_shadow].ref_pred
              ));
        check(s2_meta.btb.hit == blocks[s2_idx_shadow].ref_hit, "S2 BTB hit metadata");
        check(!s2_meta.btb.hit || s2_meta.btb.way == blocks[s2_idx_shadow].ref_way,
              "S2 BTB way metadata");
        check(s2_meta.bim == blocks[s2_idx_shadow].ref_bim, $sformatf(
              "S2 bimodal metadata %p, expected %p", s2_meta.bim, blocks[s2_idx_shadow].ref_bim));
        check(s2_meta.ubtb.hit == blocks[s2_idx_shadow].ubtb_hit, "S2 micro-BTB hit metadata");
        check(s2_meta.hist == hist_cp(blocks[s2_idx_shadow].path, Cfg), $sformatf(
              "S2 history checkpoint %p, expected %p", s2_meta.hist,
              hist_cp(blocks[s2_idx_shadow].path, Cfg)));
        check(s2_meta.ras == ras_cp(blocks[s2_idx_shadow].ras), $sformatf(
              "S2 return-stack checkpoint %p, expected %p", s2_meta.ras,
              ras_cp(blocks[s2_idx_shadow].ras)));
        if (blocks[s2_idx_shadow].tage_on) begin
          check(s2_meta.tage == blocks[s2_idx_shadow].tage_meta, "S2 TAGE metadata");
        end
        if (blocks[s2_idx_shadow].ind_on) begin
          check(s2_meta.ind == blocks[s2_idx_shadow].ind_meta, "S2 indirect metadata");
        end
        n_hist_checks++;
      end

      // Checkpoint before the S0 block, and the history that TAGE and the indirect tables see
      if (alloc_valid && alloc_ready) begin
        check(dut.u_tage.req_hist_i == hist_cp(path, Cfg) &&
              dut.u_ind.req_hist_i == hist_cp(path, Cfg), $sformatf(
              "S0 history %p, expected %p (cycle %0d, restore %b from S2 %b)",
              dut.u_tage.req_hist_i, hist_cp(path, Cfg), cycle, restore_valid, restore_from_s2));
      end

      // Record a fired block with the reference prediction of the arrays as read now
      arrays_ok = !btb_busy_knob && !bim_busy_knob && !tage_busy_knob && !ind_busy_knob;
      if (alloc_valid && alloc_ready) begin
        blocks[ftq_idx].pc = alloc_pc;
        blocks[ftq_idx].s0_pred = alloc_pred;
        blocks[ftq_idx].s0_next = alloc_next_pc;
        blocks[ftq_idx].ubtb_hit = dut.ubtb_hit;
        blocks[ftq_idx].fire_cycle = cycle;
        blocks[ftq_idx].fired = 1'b1;
        blocks[ftq_idx].serial = fire_serial++;
        blocks[ftq_idx].path = path;
        blocks[ftq_idx].ras = ras;
        blocks[ftq_idx].hist_cp = hist_cp(path, Cfg);
        blocks[ftq_idx].ras_cp = ras_cp(ras);
        blocks[ftq_idx].tage_meta = tage_meta_of(alloc_pc, hist_cp(path, Cfg));
        blocks[ftq_idx].ind_meta = ind_meta_of(alloc_pc, hist_cp(path, Cfg));
        blocks[ftq_idx].tage_on = tage_enable && !tage_busy_knob;
        blocks[ftq_idx].ind_on = ind_enable;
        ref_predict(alloc_pc, FetchBytes, arrays_ok && btb_enable,
                    arrays_ok && bim_enable, tage_enable, ind_enable,
                    ras_enable && ras.depth > 0, {ras.entry[ras.ptr], 1'b0},
                    blocks[ftq_idx].ref_pred, blocks[ftq_idx].ref_next, blocks[ftq_idx].ref_hit,
                    blocks[ftq_idx].ref_way, blocks[ftq_idx].ref_bim);
        if (blocks[ftq_idx].ref_pred.taken && blocks[ftq_idx].ref_hit &&
            ind_target.exists(packet_base(alloc_pc, FetchBytes)) && ind_enable &&
            blocks[ftq_idx].ref_next == ind_target[packet_base(alloc_pc, FetchBytes)])
          n_ind_targets++;
        if (tage_enable && tage_provided.exists(packet_base(alloc_pc, FetchBytes)) &&
            blocks[ftq_idx].ref_hit) n_tage_flips++;
        path_add(path, pred_bits(alloc_pred));
        ras_act(ras, Cfg.RasEntries, pred_act(alloc_pc, FetchBytes, alloc_pred));
        if (fires == 0) first_fire_cycle = cycle;
        fires++;
        last_fired_idx = ftq_idx;
        last_fire_cycle = cycle;
        last_fire_pc = alloc_pc;
      end

      // An override rebuilds history and stack at once; other redirects one cycle later
      if (redirect.valid && redirect.src == SqSrcOverride) begin
        path = blocks[s2_idx_shadow].path;
        path_add(path, pred_bits(blocks[s2_idx_shadow].ref_pred));
        ras_restore(ras, Cfg.RasEntries, ras_cp(blocks[s2_idx_shadow].ras), pred_act(
                    blocks[s2_idx_shadow].pc, FetchBytes, blocks[s2_idx_shadow].ref_pred));
      end else if (redirect.valid) begin
        check(blocks[redirect.ftq_idx].fired, "redirect names a squashed block");
        restore_due = 1'b1;
        restore_due_idx = redirect.ftq_idx;
        restore_due_s2 = s2_busy && s2_idx_shadow == redirect.ftq_idx;
        restore_due_bits = random_bits();
        restore_due_act = '{op: sq_ras_op_e'($urandom_range(3)), push: {$urandom, 15'($urandom)}};
      end

      // Blocks younger than the named one are gone, and the stimulus must not name them again
      if (redirect.valid) begin
        foreach (blocks[i]) begin
          if (blocks[i].fired && blocks[i].serial > blocks[redirect.ftq_idx].serial) begin
            blocks[i].fired = 1'b0;
          end
        end
      end

      // Advance the shadow pipeline
      s2_busy = s1_busy && !redirect.valid;
      s2_idx_shadow = s1_idx_shadow;
      s1_busy = alloc_valid && alloc_ready;
      s1_idx_shadow = ftq_idx;
      if (redirect.valid) expect_pc = redirect.target;
      else if (alloc_valid && alloc_ready) expect_pc = alloc_next_pc;
    end
  end

  // Stimulus helpers, all applied on the falling edge
  task automatic quiet_inputs();
    be_valid = 1'b0;
    be_redirect = '0;
    pd_redirect = '0;
    update = '0;
  endtask

  task automatic tick();
    @(negedge clk);
    quiet_inputs();
  endtask

  // The boot PC is valid only in the first cycle after reset, so that a sample at any other
  // edge shows up as a wrong S0 PC
  task automatic do_reset(input int unsigned cycles);
    sq_vaddr_t boot_value;
    boot_value = boot_pc;
    rst_n = 1'b0;
    quiet_inputs();
    boot_pc = boot_value ^ 48'h0000_0040_0000;
    repeat (cycles) @(negedge clk);
    fires = 0;
    rst_n = 1'b1;
    boot_pc = boot_value;
    @(negedge clk);
    boot_pc = boot_value ^ 48'h0000_0080_0000;
  endtask

  task automatic load_loop();
    sq_btb_entry_t entry;
    btb_table.delete();
    bim_p.delete();
    bim_h.delete();
    bim_w.delete();

    entry = '0;
    entry.slots[0] = make_slot(PcA, 2, SqCfiBranch, 48'h0000_8000_0800);
    entry.slots[1] = make_slot(PcA, 6, SqCfiBranch, PcB);
    btb_table[PcA] = entry;
    bim_p[PcA] = 16'h0040;
    bim_h[PcA] = 16'h0044;

    entry = '0;
    entry.slots[0] = make_slot(PcB, 1, SqCfiJump, 48'h0000_8000_9000);
    entry.slots[1] = make_slot(PcB, 5, SqCfiCall, PcC);
    btb_table[packet_base(PcB, FetchBytes)] = entry;

    entry = '0;
    entry.slots[0] = make_slot(PcC, 3, SqCfiRet, PcD);
    btb_table[PcC] = entry;

    entry = '0;
    entry.slots[0] = make_slot(PcD, 0, SqCfiBranch, 48'h0000_8000_0400);
    entry.slots[1] = make_slot(PcD, 1, SqCfiBranch, 48'h0000_8000_0500);
    entry.cut = 1'b1;
    btb_table[PcD] = entry;
    bim_p[PcD] = 16'h0000;

    entry = '0;
    entry.slots[0] = make_slot(PcE, 0, SqCfiJump, PcA);
    btb_table[PcE] = entry;
  endtask

  // Back-end restart that takes S0 to a PC
  task automatic restart_at(input sq_vaddr_t pc);
    tick();
    be_valid = 1'b1;
    be_redirect = '{
        kind: SqRedirRestart,
        ftq_idx: last_fired_idx,
        offset: 5'sd0,
        taken: 1'b0,
        target: pc
    };
  endtask

  // Send one commit update of a packet's two branches
  task automatic send_update(input sq_vaddr_t pc, input logic [1:0] taken);
    sq_btb_entry_t entry;
    entry = '0;
    if (btb_table.exists(packet_base(pc, FetchBytes)))
      entry = btb_table[packet_base(pc, FetchBytes)];
    update = '0;
    update.valid = 1'b1;
    update.pc = pc;
    for (int s = 0; s < 2; s++) begin
      update.pd.cfi[s].valid  = entry.slots[s].valid;
      update.pd.cfi[s].offset = entry.slots[s].offset;
      update.pd.cfi[s].kind   = entry.slots[s].kind;
    end
    update.br_taken = taken;
    // Block end at the first taken branch, else the packet end
    update.taken = |taken;
    update.end_offset = sq_hw_t'(Halfwords - 1);
    if (taken[1]) update.end_offset = entry.slots[1].offset;
    if (taken[0]) update.end_offset = entry.slots[0].offset;
  endtask

  // Random program around a 2 MiB boundary, so that carries are used
  sq_vaddr_t program_pcs[$];

  function automatic sq_vaddr_t random_program_pc();
    return program_pcs[$urandom_range(program_pcs.size()-1)];
  endfunction

  task automatic load_random_packet(input sq_vaddr_t base);
    sq_btb_entry_t entry;
    int unsigned first;
    int unsigned second;
    sq_vaddr_t target;
    sq_cfi_e kinds[7] = '{
        SqCfiBranch,
        SqCfiBranch,
        SqCfiBranch,
        SqCfiJump,
        SqCfiCall,
        SqCfiRet,
        SqCfiInd
    };

    if ($urandom_range(9) < 2) begin
      btb_table.delete(base);
      return;
    end
    entry = '0;
    entry.tag = BtbTagBits'($urandom);
    first = $urandom_range(Halfwords - 1);
    second = $urandom_range(Halfwords - 1, first);
    for (int s = 0; s < 2; s++) begin
      if (s == 1 && (second == first || $urandom_range(3) == 0)) break;
      target = ($urandom_range(3) == 0) ? (RandomBase + 2 * sq_vaddr_t'($urandom_range(4194303))) -
          48'h0000_0040_0000 : random_program_pc();
      if (!sq_target_fits(base, target)) target = random_program_pc();
      entry.slots[s] = make_slot(base, (s == 0) ? first : second, kinds[$urandom_range(6)], target);
    end
    entry.cut = ($urandom_range(2) == 0);
    btb_table[base] = entry;
    bim_p[base] = 16'($urandom);
    bim_h[base] = 16'($urandom);
    bim_w[base] = {$urandom, $urandom};
    tage_provided.delete(base);
    tage_taken.delete(base);
    ind_target.delete(base);
    if ($urandom_range(1)) begin
      tage_provided[base] = 2'($urandom);
      tage_taken[base] = 2'($urandom);
    end
    if ($urandom_range(1)) ind_target[base] = random_program_pc();
  endtask

  task automatic load_random_program(input int unsigned packets);
    sq_vaddr_t base;
    btb_table.delete();
    bim_p.delete();
    bim_h.delete();
    bim_w.delete();
    tage_provided.delete();
    tage_taken.delete();
    ind_target.delete();
    program_pcs.delete();
    for (int i = 0; i < packets; i++) begin
      base = RandomBase - 48'h0000_0000_6000 + sq_vaddr_t'($urandom_range(3071)) * FetchBytes;
      program_pcs.push_back(base + 2 * sq_vaddr_t'($urandom_range(Halfwords - 1)));
    end
    foreach (program_pcs[i]) load_random_packet(packet_base(program_pcs[i], FetchBytes));
  endtask

  // Directed phase results
  int unsigned combo_seen[5];
  int unsigned seed;

  initial begin
    int unsigned start_cycle;
    int unsigned start_fires;
    int unsigned start_overrides;
    int unsigned start_next_block;
    int unsigned fire_a;
    sq_ftq_idx_t idx_a;
    bit found;
    int unsigned ranking_case;
    sq_ftq_idx_t pick_idx;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Reset falls after time 0, so that the asynchronous reset has an edge before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    boot_pc = PcA;
    alloc_ready = 1'b1;
    ubtb_enable = 1'b1;
    btb_enable = 1'b1;
    bim_enable = 1'b1;
    tage_enable = 1'b1;
    ind_enable = 1'b1;
    sc_enable = 1'b1;
    loop_enable = 1'b1;
    ras_enable = 1'b0;
    {btb_busy_knob, bim_busy_knob, btb_aged_knob, bim_aged_knob} = '0;
    {tage_aged_knob, ind_aged_knob} = '0;
    {btb_drop_knob, bim_drop_knob, tage_busy_knob, ind_busy_knob} = '0;
    fires = 0;
    overrides = 0;
    quiet_inputs();
    load_loop();

    // Boot: the boot PC is taken in the first cycle after reset and offered in the second
    do_reset(4);
    @(posedge clk);
    #1;
    check(fires == 1 && first_fire_cycle == 2, "boot block not allocated in the second cycle");

    // Loop from the micro-BTB: after one pass, one block per cycle with no redirect
    repeat (30) tick();
    start_cycle = cycle;
    start_fires = fires;
    start_overrides = overrides;
    repeat (40) tick();
    check(fires - start_fires == cycle - start_cycle, $sformatf(
          "micro-BTB loop: %0d blocks in %0d cycles", fires - start_fires, cycle - start_cycle));
    check(overrides == start_overrides, "micro-BTB loop still overridden after training");
    check(overrides == 4, $sformatf(
          "cold micro-BTB loop raised %0d overrides, expected 4", overrides));
    $display("tb: loop phase done, %0d blocks, %0d overrides", fires, overrides);

    // Override: the bimodal now says not taken for A's branch, the micro-BTB still says taken
    bim_p[PcA] = 16'h0000;
    found = 1'b0;
    fire_a = 0;
    idx_a = '0;
    for (int i = 0; i < 40 && !found; i++) begin
      @(posedge clk);
      #1;
      if (last_fire_cycle == cycle && last_fire_pc == PcA) begin
        fire_a = cycle;
        idx_a  = last_fired_idx;
        found  = 1'b1;
      end
    end
    check(found, "block A never fired after the bimodal change");
    @(posedge clk);
    @(posedge clk);
    #1;
    check(last_override_cycle == fire_a + 2, "override not raised two cycles after block A");
    check(last_override_target == PcA + FetchBytes, "override target is not A's fall-through");
    @(posedge clk);
    #1;
    check(last_fire_cycle == fire_a + 3 && last_fire_pc == PcA + FetchBytes,
          "override target not allocated in the cycle after the override (two bubbles)");
    check(idx_a == last_fired_idx - 1'b1 || (idx_a == FtqEntries - 1 && last_fired_idx == 0),
          "block after the override does not follow the overridden block's index");
    @(negedge clk);
    repeat (20) tick();
    start_overrides = overrides;
    repeat (20) tick();
    check(overrides == start_overrides, "retrained loop A -> E still overridden");
    $display("tb: override phase done");

    // Ranking: block A overrides every time; back end and pre-decode redirects land on top of it
    ranking_case = 0;
    for (int i = 0; i < 600; i++) begin
      @(negedge clk);
      quiet_inputs();
      if (s2_busy && blocks[s2_idx_shadow].pc == PcA &&
          compared(blocks[s2_idx_shadow].ref_pred) != compared(blocks[s2_idx_shadow].s0_pred)) begin
        unique case (ranking_case)
          0: begin
            be_valid = 1'b1;
            be_redirect = '{
                kind: SqRedirMispredict,
                ftq_idx: idx_back(s2_idx_shadow, 1),
                offset: 5'sd3,
                taken: 1'b1,
                target: PcA
            };
            pd_redirect = '{
                valid: 1'b1,
                ftq_idx: s2_idx_shadow,
                taken: 1'b1,
                end_offset: 4'd5,
                target: PcA
            };
          end
          1: begin
            pd_redirect = '{
                valid: 1'b1,
                ftq_idx: s2_idx_shadow,
                taken: 1'b1,
                end_offset: 4'd6,
                target: PcA
            };
          end
          2: begin
            pd_redirect = '{
                valid: 1'b1,
                ftq_idx: idx_back(s2_idx_shadow, 1),
                taken: 1'b0,
                end_offset: sq_hw_t'(Halfwords - 1),
                target: PcA
            };
          end
          3: begin
            be_valid = 1'b1;
            be_redirect = '{
                kind: SqRedirReplay,
                ftq_idx: idx_back(s2_idx_shadow, 1),
                offset: -5'sd1,
                taken: 1'b0,
                target: PcA
            };
          end
          default: ;
        endcase
        combo_seen[ranking_case]++;
        ranking_case = (ranking_case + 1) % 5;
      end
      if (last_fire_pc == PcA && last_fire_cycle == cycle) bim_p[PcA] = bim_p[PcA] ^ 16'h0040;
    end
    foreach (combo_seen[i])
    check(combo_seen[i] > 2, $sformatf("ranking case %0d hit only %0d times", i, combo_seen[i]));
    tick();
    $display("tb: ranking phase done, cases %p", combo_seen);

    // Commit updates move the micro-BTB counter of A's branch
    load_loop();
    restart_at(PcA);
    repeat (40) tick();
    start_overrides = overrides;
    repeat (10) tick();
    check(overrides == start_overrides, "loop not settled before the counter updates");
    $display("tb: counter update phase starts at cycle %0d", cycle);
    send_update(PcA, 2'b00);
    tick();
    send_update(PcA, 2'b00);
    tick();
    send_update(PcB, 2'b00);
    tick();
    start_overrides = overrides;
    repeat (12) tick();
    check(overrides == start_overrides + 1, $sformatf(
          "not-taken updates gave %0d overrides, expected 1", overrides - start_overrides));
    check(last_override_s0.taken == 1'b0 && last_override_s0.end_offset == Halfwords - 1,
          "micro-BTB still predicted a taken branch after two not-taken updates");
    start_overrides = overrides;
    repeat (20) tick();
    check(overrides == start_overrides, "loop not settled after the not-taken updates");

    // Taken updates raise the first branch's counter past the bimodal's not-taken
    for (int i = 0; i < 3; i++) begin
      send_update(PcA, 2'b11);
      tick();
    end
    start_overrides = overrides;
    repeat (12) tick();
    check(overrides == start_overrides + 1, $sformatf(
          "taken updates gave %0d overrides, expected 1", overrides - start_overrides));
    check(last_override_s0.taken == 1'b1 && last_override_s0.end_offset == 2,
          "micro-BTB did not predict the first branch taken after taken updates");
    start_overrides = overrides;
    repeat (20) tick();
    check(overrides == start_overrides, "loop not settled after the taken updates");
    $display("tb: counter update phase done");

    // A BTB entry that goes away is dropped from the micro-BTB after one override
    btb_table[PcF] = '{tag: '0, cut: 1'b0, slots: '{'0, make_slot(PcF, 0, SqCfiJump, PcA)}};
    btb_table.delete(packet_base(PcB, FetchBytes));
    repeat (30) tick();
    start_overrides = overrides;
    repeat (20) tick();
    check(overrides == start_overrides, "stale micro-BTB entry still overridden");
    $display("tb: stale entry phase done");

    // Calls and returns: a function called from a loop returns through the stack in S0
    begin
      sq_btb_entry_t entry;
      sq_vaddr_t pc_call;
      sq_vaddr_t pc_func;
      pc_call = 48'h0000_8000_5000;
      pc_func = 48'h0000_8000_6000;
      entry = '0;
      entry.slots[0] = make_slot(pc_call, 1, SqCfiCall, pc_func);
      entry.slots[1] = make_slot(pc_call, 3, SqCfiJump, pc_call);
      btb_table[pc_call] = entry;
      entry = '0;
      entry.slots[0] = make_slot(pc_func, 0, SqCfiRet, 48'h0000_8000_7000);
      btb_table[pc_func] = entry;
      ras_enable = 1'b1;
      restart_at(pc_call);
      repeat (40) tick();
      start_overrides = overrides;
      start_fires = n_ras_returns;
      repeat (40) tick();
      check(overrides == start_overrides, $sformatf(
            "call and return loop overridden %0d times with the stack", overrides - start_overrides));
      check(n_ras_returns - start_fires >= 10, "S0 did not take returns from the stack");
      check(last_fire_pc != 48'h0000_8000_7000, "return went to the BTB's target");
    end
    $display("tb: return stack phase done");

    // FTQ full now and then: S0 waits, S1 and S2 drain
    for (int i = 0; i < 120; i++) begin
      tick();
      alloc_ready = $urandom_range(1);
    end
    alloc_ready   = 1'b1;

    // Aged updates hold S0, one array at a time
    btb_aged_knob = 1'b1;
    repeat (3) tick();
    btb_aged_knob = 1'b0;
    bim_aged_knob = 1'b1;
    repeat (3) tick();
    bim_aged_knob  = 1'b0;
    tage_aged_knob = 1'b1;
    repeat (3) tick();
    tage_aged_knob = 1'b0;
    ind_aged_knob  = 1'b1;
    repeat (3) tick();
    ind_aged_knob = 1'b0;

    // Neither a back-end redirect's target nor the block after it is held by an aged update, and
    // the block after that is
    start_fires = n_aged_after_redirect;
    start_next_block = n_aged_next_block;
    tage_aged_knob = 1'b1;
    restart_at(PcA);
    repeat (4) tick();
    tage_aged_knob = 1'b0;
    check(n_aged_after_redirect == start_fires + 1, "an aged update held a redirect target");
    check(n_aged_next_block == start_next_block + 1,
          "an aged update held the block after a back-end redirect target");

    // A pre-decode redirect's target is not held, and the block after it is
    start_fires = n_aged_after_redirect;
    start_next_block = n_aged_next_block;
    tick();
    bim_aged_knob = 1'b1;
    pd_redirect = '{
        valid: 1'b1,
        ftq_idx: last_fired_idx,
        taken: 1'b1,
        end_offset: sq_hw_t'(Halfwords - 1),
        target: PcB
    };
    repeat (3) tick();
    bim_aged_knob = 1'b0;
    check(n_aged_after_redirect == start_fires + 1, "an aged update held a pre-decode target");
    check(n_aged_next_block == start_next_block, "the block after a pre-decode target passed");

    // Busy arrays, enables
    btb_busy_knob = 1'b1;
    repeat (20) tick();
    btb_busy_knob = 1'b0;
    bim_busy_knob = 1'b1;
    repeat (20) tick();
    bim_busy_knob = 1'b0;
    ubtb_enable   = 1'b0;
    repeat (20) tick();
    ubtb_enable = 1'b1;
    btb_enable  = 1'b0;
    repeat (20) tick();
    btb_enable = 1'b1;
    bim_enable = 1'b0;
    repeat (20) tick();
    bim_enable = 1'b1;
    repeat (20) tick();
    $display("tb: stall, busy and enable phases done");

    // Random program with random stalls, redirects, array changes and commit updates
    load_random_program(24);
    boot_pc = random_program_pc();
    do_reset(3);
    for (int i = 0; i < 6000; i++) begin
      tick();
      // The drop count follows the drops of the previous cycle
      if (rst_n) begin
        check(update_drop == (btb_drop_knob || bim_drop_knob),
              "update drop is not the OR of the last cycle's drops");
      end
      if (i == 3000) begin
        boot_pc = random_program_pc();
        do_reset(2);
        continue;
      end
      alloc_ready = $urandom_range(9) < 8;
      btb_aged_knob = $urandom_range(29) == 0;
      bim_aged_knob = $urandom_range(29) == 0;
      tage_aged_knob = $urandom_range(39) == 0;
      ind_aged_knob = $urandom_range(39) == 0;
      btb_busy_knob = (i % 1000) < 30;
      bim_busy_knob = (i % 1000) >= 500 && (i % 1000) < 520;
      btb_drop_knob = $urandom_range(15) == 0;
      bim_drop_knob = $urandom_range(15) == 0;
      ubtb_enable = (i % 1500) >= 40;
      tage_enable = (i % 1300) >= 100;
      ind_enable = (i % 1100) >= 100;
      ras_enable = (i % 1700) >= 100;
      tage_busy_knob = (i % 1000) >= 700 && (i % 1000) < 720;
      ind_busy_knob = (i % 1000) >= 800 && (i % 1000) < 815;
      if ($urandom_range(29) == 0) begin
        load_random_packet(packet_base(random_program_pc(), FetchBytes));
      end
      pick_idx = idx_back(last_fired_idx, $urandom_range(3));
      if ($urandom_range(19) == 0 && blocks[pick_idx].fired) begin
        be_valid = 1'b1;
        be_redirect = '{
            kind: sq_redir_kind_e'($urandom_range(3)),
            ftq_idx: pick_idx,
            offset: sq_offset_t'($urandom_range(Halfwords) - 1),
            taken: 1'($urandom),
            target: random_program_pc()
        };
      end
      pick_idx = (s2_busy && $urandom_range(1)) ? s2_idx_shadow :
          idx_back(last_fired_idx, $urandom_range(2, 4));
      if ($urandom_range(14) == 0 && blocks[pick_idx].fired) begin
        pd_redirect = '{
            valid: 1'b1,
            ftq_idx: pick_idx,
            taken: 1'($urandom),
            end_offset: sq_hw_t'($urandom_range(Halfwords - 1)),
            target: random_program_pc()
        };
      end
      if ($urandom_range(3) == 0) begin
        send_update(random_program_pc(), 2'($urandom));
      end
    end
    {btb_busy_knob, bim_busy_knob, btb_aged_knob, bim_aged_knob} = '0;
    {tage_aged_knob, ind_aged_knob} = '0;
    {btb_drop_knob, bim_drop_knob, tage_busy_knob, ind_busy_knob} = '0;
    repeat (5) tick();
    check(btb_updates > 0 && bim_updates > 0 && tage_updates > 0 && ind_updates > 0,
          "updates never reached the arrays");
    check(overrides > 100, $sformatf("random phase raised only %0d overrides", overrides));
    $display("tb: %0d restores (%0d from S2, %0d with an S0 block), %0d returns from the stack",
             n_restores, n_restores_s2, n_restore_fires, n_ras_returns);
    $display("tb: %0d indirect targets, %0d blocks with TAGE directions, %0d checkpoints checked",
             n_ind_targets, n_tage_flips, n_hist_checks);
    check(n_restores > 200 && n_restores_s2 > 5 && n_restore_fires > 100,
          "too few restores from the FTQ");
    check(n_ras_returns > 50 && n_ind_targets > 20 && n_tage_flips > 200,
          "too few returns, indirect targets or TAGE directions");
    $display("tb: %0d redirect targets and %0d blocks after a back-end target met an aged update",
             n_aged_after_redirect, n_aged_next_block);
    check(n_aged_after_redirect > 1, "no redirect target met an aged update");
    check(n_aged_next_block > 1, "no block after a back-end target met an aged update");

    // Corrector events. Both slots of A's packet were inverted: slot 0's TAGE direction was wrong
    // and slot 1's right. The slot whose loop prediction was used is left out (2: none used).
    for (int used_slot = 0; used_slot < 3; used_slot++) begin
      logic [1:0] counted;
      tick();
      update = '0;
      update.valid = 1'b1;
      update.pc = PcA;
      for (int s = 0; s < 2; s++) begin
        update.pd.cfi[s].valid = 1'b1;
        update.pd.cfi[s].offset = sq_hw_t'(2 + 4 * s);
        update.pd.cfi[s].kind = SqCfiBranch;
        update.pred_slots[s] = '{valid: 1'b1, offset: sq_hw_t'(2 + 4 * s), kind: SqCfiBranch};
        update.meta.sc[s].valid = 1'b1;
        update.meta.sc[s].invert = 1'b1;
        update.meta.tage[s].taken = 1'b1;
      end
      update.br_taken = 2'b10;
      update.taken = 1'b1;
      update.end_offset = sq_hw_t'(6);
      if (used_slot < 2) begin
        update.meta.loop.hit[used_slot[0]] = 1'b1;
        update.meta.loop.slot = used_slot[0];
        update.meta.loop.avail = 1'b1;
        update.meta.loop.used = 1'b1;
        update.meta.loop.dir = update.br_taken[used_slot];
      end
      tick();
      counted = (used_slot == 0) ? 2'b10 : (used_slot == 1) ? 2'b01 : 2'b11;
      check(sc_invert_right == (counted & 2'b01) && sc_invert_wrong == (counted & 2'b10),
            $sformatf("corrector events right %b, wrong %b with the loop used on slot %0d",
                      sc_invert_right, sc_invert_wrong, used_slot));
    end
    $display("tb: corrector event phase done");

    $display("tb: %0d blocks, %0d overrides, %0d checks", fires, overrides, checks);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb: %0d checks failed", errors);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "tb: timeout");
  end

endmodule
