// Predictor checkers' shared state: expectations from the committed stream and event counts
package sq_tb_pred_pkg;
  import sq_pkg::*;
  import sq_tb_pkg::*;

  // Committed block, in commit order, as the back-end model saw it
  typedef struct {
    int idx;
    int position;
    bit empty;
  } sq_tb_commit_t;

  // Conditional outcomes of the trace; cond_before[n] counts those among its first n instructions
  bit cond_bits[$];
  int cond_before[$];

  // Trace positions of the back-end redirects sampled and not yet checked at their restore
  int restore_due[$];
  sq_tb_commit_t commits[$];

  // Set by the restore check when the design has a history unit to bind to
  bit hist_present;
  longint unsigned restores_checked;
  longint unsigned checkpoints_checked;
  longint unsigned blocks_without_update;
  longint unsigned ras_repairs_checked;
  longint unsigned sweeps_seen;
  longint unsigned sweep_drops;

  // Main BTB sets that hold one tag in two valid ways, now and over the run
  int btb_copy_sets;
  longint unsigned btb_copies_made;

  // Update-queue traffic per instance path
  longint unsigned queue_pushes[string];
  longint unsigned queue_drops[string];

  // Return and indirect targets: committed instances whose target differs from the last target
  // of the same BTB entry (block start and CFI), and the instances that were mispredicted
  u64_t last_target[string];
  bit mispredicted[int];
  longint unsigned changed_count[2];
  longint unsigned changed_correct[2];
  longint unsigned mispredict_count[2];

  localparam int KindReturn = 0;
  localparam int KindIndirect = 1;

  function automatic bit is_conditional(int unsigned raw, bit rvc);
    if (rvc) return raw[1:0] == 2'b01 && raw[15:14] == 2'b11;
    return raw[6:0] == 7'b1100011;
  endfunction

  function automatic bit is_link(int unsigned register);
    return register == 1 || register == 5;
  endfunction

  // Kind of a jalr, c.jr or c.jalr by the link-register hints; SqCfiNone for anything else
  function automatic sq_cfi_e jump_kind(int unsigned raw, bit rvc);
    int unsigned rd;
    int unsigned rs1;
    if (rvc) begin
      if (raw[1:0] != 2'b10 || raw[15:13] != 3'b100 || raw[6:2] != 0 || raw[11:7] == 0)
        return SqCfiNone;
      rs1 = raw[11:7];
      rd  = raw[12] ? 1 : 0;
    end else begin
      if (raw[6:0] != 7'b1100111) return SqCfiNone;
      rd  = raw[11:7];
      rs1 = raw[19:15];
    end
    if (is_link(rd) && is_link(rs1) && rd != rs1) return SqCfiRetCall;
    if (is_link(rd)) return SqCfiIndCall;
    if (is_link(rs1)) return SqCfiRet;
    return SqCfiInd;
  endfunction

  // Return (0), indirect (1) or neither (-1)
  function automatic int target_kind(int index);
    sq_cfi_e kind = jump_kind(trace.insns[index].insn, trace.insns[index].rvc);
    if (kind == SqCfiRet || kind == SqCfiRetCall) return KindReturn;
    if (kind == SqCfiInd || kind == SqCfiIndCall) return KindIndirect;
    return -1;
  endfunction

  // A self-test without a trace fills the two lists itself
  function automatic void build_history();
    if (trace == null || cond_before.size() == trace.insns.size() + 1) return;
    cond_bits.delete();
    cond_before.delete();
    foreach (trace.insns[t]) begin
      cond_before.push_back(cond_bits.size());
      if (is_conditional(trace.insns[t].insn, trace.insns[t].rvc)) begin
        cond_bits.push_back(trace.successor(t) != trace.insns[t].pc + trace.length_bytes(t));
      end
    end
    cond_before.push_back(cond_bits.size());
  endfunction

  function automatic int unsigned index_bits(sq_cfg_t cfg);
    return $clog2(cfg.TageRows);
  endfunction

  // History checkpoint after the first position instructions of the trace, by the fold's closed
  // form: bit h[i] (h[0] newest) of a table's newest L bits lands at bit i mod W
  function automatic sq_hist_cp_t hist_expect(sq_cfg_t cfg, int position);
    sq_hist_cp_t cp;
    int count;
    int unsigned width = index_bits(cfg);
    build_history();
    cp = '0;
    count = cond_before[position];
    cp.ptr = GhistPtrBits'(count % int'(cfg.GhistBits));
    for (int table_index = 0; table_index < int'(cfg.TageTables); table_index++) begin
      int length = int'(cfg.TageHist[table_index]);
      for (int i = 0; i < length && i < count; i++) begin
        if (cond_bits[count-1-i]) begin
          cp.idx[table_index][i%width] ^= 1'b1;
          cp.tag0[table_index][i%TageTagBits] ^= 1'b1;
          cp.tag1[table_index][i%(TageTagBits-1)] ^= 1'b1;
        end
      end
    end
    return cp;
  endfunction

  function automatic string hist_diff(sq_cfg_t cfg, sq_hist_cp_t got, sq_hist_cp_t expected);
    string text = "";
    if (got.ptr != expected.ptr)
      text = {text, $sformatf(" ptr %0d (expected %0d)", got.ptr, expected.ptr)};
    for (int table_index = 0; table_index < MaxTageTables; table_index++) begin
      if (got.idx[table_index] != expected.idx[table_index] ||
          got.tag0[table_index] != expected.tag0[table_index] ||
          got.tag1[table_index] != expected.tag1[table_index]) begin
        text = {
          text,
          $sformatf(
              " table %0d idx %h tag0 %h tag1 %h (expected %h %h %h)",
              table_index,
              got.idx[table_index],
              got.tag0[table_index],
              got.tag1[table_index],
              expected.idx[table_index],
              expected.tag0[table_index],
              expected.tag1[table_index]
          )
        };
      end
    end
    return text;
  endfunction

  // Back-end model hooks
  function automatic void reset_expectations();
    restore_due.delete();
    commits.delete();
    last_target.delete();
    mispredicted.delete();
  endfunction

  function automatic void redirect_sampled(int position);
    restore_due.push_back(position);
  endfunction

  function automatic void block_committed(int idx, int position, bit empty);
    sq_tb_commit_t commit;
    commit.idx = idx;
    commit.position = position;
    commit.empty = empty;
    commits.push_back(commit);
  endfunction

  // A committed instruction of a block that starts at start
  function automatic void insn_committed(int index, u64_t start);
    int kind = target_kind(index);
    string key;
    u64_t target;
    if (kind < 0) return;
    key = $sformatf("%h:%h", start, trace.insns[index].pc);
    target = trace.successor(index);
    if (last_target.exists(key) && last_target[key] != target) begin
      changed_count[kind]++;
      if (!mispredicted.exists(index)) begin
        changed_correct[kind]++;
        if (plusarg("target_debug", 0) != 0) begin
          $display("SQ-TB: %h in the block at %h went to %h after %h without a redirect",
                   trace.insns[index].pc, start, target, last_target[key]);
        end
      end
    end
    last_target[key] = target;
  endfunction

  // The back end redirects after the instruction at index, a CFI whose successor was wrong
  function automatic void cfi_mispredicted(int index);
    int kind = target_kind(index);
    if (kind < 0) return;
    mispredicted[index] = 1;
    mispredict_count[kind]++;
  endfunction

  function automatic void queue_event(string path, bit push, bit drop);
    if (!queue_pushes.exists(path)) begin
      queue_pushes[path] = 0;
      queue_drops[path]  = 0;
    end
    if (push) queue_pushes[path]++;
    if (drop) queue_drops[path]++;
  endfunction

  function automatic longint unsigned drops_matching(string pattern,
                                                     output longint unsigned pushes);
    longint unsigned drops = 0;
    pushes = 0;
    foreach (queue_drops[path]) begin
      for (int i = 0; i + pattern.len() <= path.len(); i++) begin
        if (path.substr(i, i + pattern.len() - 1) == pattern) begin
          drops += queue_drops[path];
          pushes += queue_pushes[path];
          break;
        end
      end
    end
    return drops;
  endfunction

  // Knobs of the checks: bim_drop_check (the bimodal queue must drop nothing) and target_check
  // (mispredicts against the targets that changed: bit 0 returns, bit 1 indirect jumps)
  function automatic int unsigned plusarg(string name, int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // End-of-run checks and figures; the checks that a row asks for by knob
  function automatic void final_report(string target, int unsigned ctrl,
                                       longint unsigned redirects);
    longint unsigned pushes;
    longint unsigned drops;
    string names[2] = '{"return", "indirect"};
    int unsigned enable_bit[2] = '{4, 5};
    $display("SQ-TB: predictor checks: %0d restores, %0d checkpoints, %0d return-stack repairs",
             restores_checked, checkpoints_checked, ras_repairs_checked);
    $display("SQ-TB: %0d predictor sweeps seen, %0d updates dropped by a sweep", sweeps_seen,
             sweep_drops);
    if (blocks_without_update != 0)
      $display("SQ-TB: %0d non-empty committed blocks sent no update", blocks_without_update);
    if (hist_present && redirects != 0 && restores_checked == 0)
      sq_tb_error("history checker: no restore checked after back-end redirects");
    if (hist_present && checkpoints_checked == 0)
      sq_tb_error("history checker: no commit checkpoint checked");
    $display("MEASURE BTB copies [%s]: %0d sets hold a block twice at the end, %0d %s", target,
             btb_copy_sets, btb_copies_made, "writes made a second copy");
    if (btb_copies_made != 0)
      sq_tb_error($sformatf(
                  "main BTB: %0d writes placed a block in a second way of its set", btb_copies_made
                  ));
    drops = drops_matching("u_tage", pushes);
    $display("MEASURE TAGE queues [%s]: %0d pushes, %0d drops", target, pushes, drops);
    drops = drops_matching("u_bim_count", pushes);
    $display("MEASURE bimodal queue [%s]: %0d pushes, %0d drops", target, pushes, drops);
    if (plusarg("bim_drop_check", 0) != 0) begin
      if (pushes == 0) sq_tb_error("bimodal queue: no push seen");
      if (drops != 0) sq_tb_error($sformatf("bimodal queue dropped %0d updates", drops));
    end
    for (int kind = 0; kind < 2; kind++) begin
      $display("MEASURE %s targets [%s]: %0d mispredicts, %0d of %0d changed targets %s",
               names[kind], target, mispredict_count[kind],
               changed_count[kind] - changed_correct[kind], changed_count[kind], "mispredicted");
    end
    // The BTB learns a target when the block commits, so a return that comes back before the
    // previous instance's update has landed can still meet the target it needs. We therefore
    // ask for most, not all, changed targets to mispredict with the predictor off, and for at
    // most half with it on.
    for (int kind = 0; kind < 2; kind++) begin
      longint unsigned wrong = changed_count[kind] - changed_correct[kind];
      if (plusarg("target_check", 0) & (1 << kind)) begin
        if (changed_count[kind] < 20) begin
          sq_tb_error(
              $sformatf(
              "%s targets: only %0d changed, too few to check", names[kind], changed_count[kind]));
          continue;
        end
        if (ctrl[enable_bit[kind]] == 1'b0 && 10 * wrong < 7 * changed_count[kind]) begin
          sq_tb_error($sformatf(
                      "%s predictor off: only %0d of %0d changed targets mispredicted",
                      names[kind],
                      wrong,
                      changed_count[kind]
                      ));
        end
        if (ctrl[enable_bit[kind]] == 1'b1 && 2 * wrong > changed_count[kind]) begin
          sq_tb_error($sformatf(
                      "%s predictor on: %0d of %0d changed targets mispredicted",
                      names[kind],
                      wrong,
                      changed_count[kind]
                      ));
        end
      end
    end
  endfunction

endpackage
