// Reference model and gshare scored at the design's update timing, with the FTQ allocation
// edges that give them their timing
package sq_tb_ref_time_pkg;
  import sq_pkg::*;
  import sq_tb_pkg::*;

  localparam int unsigned Indices = 1 << FtqIdxBits;

  // Set by the allocation monitor. A netlist run has none, so it has no timed figures.
  bit present = 1'b0;

  // Number of the next rising clock edge, moved at each falling edge by the monitor, so that a
  // process at the rising edge reads the number of that edge without a race
  longint unsigned upcoming_edge = 0;

  // Edge at which each entry was last allocated, and whether it was since the last reset
  longint unsigned allocated_at[Indices];
  bit allocated[Indices];

  // Edge of the first cycle after the last reset, and whether reset has ended since
  longint unsigned reset_edge = 0;
  bit out_of_reset = 1'b0;

  // Trace positions where an injected replay, trap return or restart starts a design block
  bit starts[int];

  sq_ref_pkg::sq_ref_model reference;
  sq_ref_pkg::sq_gshare_model gshare;

  // Back-end mispredicts of conditional branches per branch PC, beside the back end's own count,
  // and the trace positions that the design and the timed model mispredicted, with the edge of
  // the design's mispredict
  longint unsigned design_at[longint unsigned];
  longint unsigned design_missed[int];
  bit model_missed[int];

  // Allocation and commit edge of every committed block, for make ref-mpki. A block's records
  // are gathered into one line while they follow each other in the trace.
  int timing_fd = 0;
  int line_first = 0;
  int line_count = 0;
  longint unsigned line_allocated = 0;
  longint unsigned line_committed = 0;

  function automatic void clear_allocations();
    foreach (allocated[i]) allocated[i] = 1'b0;
    out_of_reset = 1'b0;
  endfunction

  // From the monitor at the first edge out of reset: the sweeps run from there
  function automatic void reset_ended(longint unsigned first_edge);
    out_of_reset = 1'b1;
    reset_edge = first_edge;
    if (!ready()) return;
    reference.sweep_from(first_edge);
    gshare.sweep_from(first_edge);
    if (timing_fd != 0) $fdisplay(timing_fd, "reset %0d", first_edge);
  endfunction

  // The back end restarts fetch at that trace position. The starts it noted behind it are
  // fetched again, so they no longer hold.
  function automatic void restart_at(int trace_index);
    int behind[$];
    foreach (starts[t]) if (t > trace_index) behind.push_back(t);
    foreach (behind[i]) starts.delete(behind[i]);
    starts[trace_index] = 1'b1;
  endfunction

  function automatic bit ready();
    return present && reference != null;
  endfunction

  // At every reset of the back-end model. Rows that check the MPKI also write the timing file,
  // named after the program and build, into the run folder.
  function automatic void reset_models(bit small_build, int unsigned enables);
    string program_name;
    design_at.delete();
    design_missed.delete();
    model_missed.delete();
    starts.delete();
    if (!present) return;
    reference = new(small_build);
    gshare = new(small_build);
    reference.set_enables(enables);
    reference.time_updates();
    gshare.time_updates();
    if (timing_fd != 0) $fclose(timing_fd);
    timing_fd  = 0;
    line_count = 0;
    if (!$test$plusargs("mpki_check=")) return;
    program_name = sq_ref_pkg::sq_ref_program_name(knobs.trace_file);
    timing_fd = $fopen($sformatf("%s-%s.timing", program_name, knobs.build_name), "w");
    if (timing_fd == 0) begin
      sq_tb_error("cannot write the block timing file");
      return;
    end
    $fdisplay(timing_fd, "# trace index, instructions, allocation edge, commit edge, latency %0d",
              reference.update_latency());
    $fdisplay(timing_fd, "# reset: first edge after reset; start: block start at a trace index");
  endfunction

  // Instructions trace_index to trace_index + count - 1 of FTQ entry idx, committed at this edge
  function automatic void run_committed(int idx, int trace_index, int count);
    longint unsigned committed = upcoming_edge;
    longint unsigned mispredicts;
    int t;
    if (!ready() || count == 0) return;
    if (!allocated[idx]) begin
      sq_tb_error($sformatf("commit of FTQ entry %0d, which the monitor saw no allocation of", idx
                  ));
      return;
    end
    if (line_count != 0 && (line_first + line_count != trace_index ||
                            line_allocated != allocated_at[idx] || line_committed != committed))
      write_line();
    if (line_count == 0) begin
      line_first = trace_index;
      line_allocated = allocated_at[idx];
      line_committed = committed;
    end
    line_count += count;
    reference.set_enables(sq_tb_block_ctrl(idx));
    for (int i = 0; i < count; i++) begin
      t = trace_index + i;
      if (starts.exists(t)) begin
        reference.start_block();
        gshare.start_block();
        if (timing_fd != 0) $fdisplay(timing_fd, "start %0d", t);
      end
      mispredicts = reference.cond_mispredicts();
      reference.set_time(allocated_at[idx], committed);
      reference.commit_insn(trace.insns[t].pc, trace.insns[t].insn, trace.insns[t].rvc,
                            trace.successor(t));
      if (reference.cond_mispredicts() != mispredicts) model_missed[t] = 1'b1;
      gshare.set_time(allocated_at[idx], committed);
      gshare.commit_insn(trace.insns[t].pc, trace.insns[t].insn, trace.insns[t].rvc,
                         trace.successor(t));
    end
  endfunction

  // Back-end mispredict of the conditional branch at that trace position
  function automatic void design_mispredict(int trace_index);
    design_at[trace.insns[trace_index].pc]++;
    design_missed[trace_index] = upcoming_edge;
  endfunction

  // Mispredicts of one PC that only the design made, with the first few of them
  function automatic string design_only(longint unsigned pc);
    int count = 0;
    string first = "";
    foreach (design_missed[t]) begin
      if (trace.insns[t].pc != pc || model_missed.exists(t)) continue;
      if (count < 4) first = {first, $sformatf(" %0d@%0d", t, design_missed[t])};
      count++;
    end
    return $sformatf("design only %0d:%s", count, first);
  endfunction

  function automatic longint design_count(longint unsigned pc);
    return design_at.exists(pc) ? longint'(design_at[pc]) : 0;
  endfunction

  function automatic longint model_count(longint unsigned pc);
    return reference.mispredicts_at.exists(pc) ? longint'(reference.mispredicts_at[pc]) : 0;
  endfunction

  // mpki_by_pc=N: the N branch PCs where the design's conditional mispredicts exceed the timed
  // model's the most. The counts per PC must add up to the totals of the MEASURE line.
  function automatic void report_by_pc(string make_target, longint unsigned design_total);
    int unsigned shown;
    longint unsigned design_sum = 0;
    longint unsigned model_sum = 0;
    longint unsigned pcs[$];
    longint unsigned best_pc;
    longint excess;
    bit found;
    bit listed[longint unsigned];
    if (!$value$plusargs("mpki_by_pc=%d", shown)) return;
    if (!ready()) begin
      sq_tb_error("mpki_by_pc: no FTQ allocation monitor, so the model has no timed figures");
      return;
    end

    // Every PC that either side mispredicted
    foreach (design_at[pc]) begin
      design_sum += design_at[pc];
      pcs.push_back(pc);
    end
    foreach (reference.mispredicts_at[pc]) begin
      model_sum += reference.mispredicts_at[pc];
      if (!design_at.exists(pc)) pcs.push_back(pc);
    end
    if (design_sum != design_total || model_sum != reference.cond_mispredicts()) begin
      sq_tb_error($sformatf("mpki_by_pc: PCs add up to %0d and %0d, the totals are %0d and %0d",
                            design_sum, model_sum, design_total, reference.cond_mispredicts()));
    end
    $display("SQ-TB: mispredicts by PC [%s]: design %0d, timed reference %0d, over %0d PCs %s",
             make_target, design_sum, model_sum, pcs.size(),
             "(the first mispredicts that only the design made, as trace index@edge)");

    // Largest excess first
    for (int unsigned n = 0; n < shown && n < pcs.size(); n++) begin
      found = 1'b0;
      excess = 0;
      best_pc = 0;
      foreach (pcs[i]) begin
        if (listed.exists(pcs[i])) continue;
        if (found && design_count(pcs[i]) - model_count(pcs[i]) <= excess) continue;
        found = 1'b1;
        excess = design_count(pcs[i]) - model_count(pcs[i]);
        best_pc = pcs[i];
      end
      listed[best_pc] = 1'b1;
      $display("SQ-TB: mispredicts by PC [%s]: %h design %0d reference %0d executed %0d; %s",
               make_target, best_pc, design_count(best_pc), model_count(best_pc),
               reference.branches_at.exists(best_pc) ? reference.branches_at[best_pc] : 0,
               design_only(best_pc));
    end
  endfunction

  function automatic void write_line();
    if (timing_fd != 0 && line_count != 0) begin
      $fdisplay(timing_fd, "%0d %0d %0d %0d", line_first, line_count, line_allocated,
                line_committed);
    end
    line_count = 0;
  endfunction

  function automatic void close_timing();
    write_line();
    if (timing_fd != 0) $fclose(timing_fd);
    timing_fd = 0;
  endfunction

endpackage
