// Conditional MPKI of the reference model and of the gshare of equal storage over committed
// traces. Both are scored with instant update, and also at the design's update timing for each
// program and build that has a timing file from a top-level row.
// The model also runs with the loop predictor, the corrector or both turned off, to show what
// each of them gains.
module tb_ref_trace;
  import sq_pkg::*;
  import sq_ref_pkg::*;
  import sq_ref_lpsc_pkg::*;

  typedef struct {
    sq_ref_addr_t pc;
    int unsigned  insn;
  } committed_t;

  typedef struct {
    longint unsigned allocated;
    longint unsigned committed;
  } cycles_t;

  committed_t   committed   [ $];
  sq_ref_addr_t end_pc;

  // Timing file per "program-build", and the cycles of each instruction of the loaded trace
  string        timing_files[string];
  cycles_t      cycles      [];

  // Block starts that the row injected, and the first edge after its reset
  bit           starts      [];
  longint unsigned reset_edge;
  bit           reset_known;

  function automatic bit load_trace(string path);
    int fd;
    int code;
    string tag;
    committed_t insn;
    longint unsigned address;
    longint unsigned size;
    longint unsigned data;
    committed.delete();
    end_pc = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while (!$feof(
        fd
    )) begin
      tag  = "";
      code = $fscanf(fd, "%s", tag);
      if (code != 1) break;
      if (tag == "I") begin
        code = $fscanf(fd, "%h %h", insn.pc, insn.insn);
        if (code != 2) return 1'b0;
        committed.push_back(insn);
      end else if (tag == "S") begin
        code = $fscanf(fd, "%h %d %h", address, size, data);
        if (code != 3) return 1'b0;
      end else if (tag == "E") begin
        code = $fscanf(fd, "%h", address);
        if (code != 1) return 1'b0;
      end else if (tag == "X") begin
        code = $fscanf(fd, "%h", end_pc);
        if (code != 1) return 1'b0;
      end else begin
        return 1'b0;
      end
    end
    $fclose(fd);
    return committed.size() > 0 && end_pc != 0;
  endfunction

  function automatic void run(sq_ref_predictor predictor);
    sq_ref_addr_t next_pc;
    bit rvc;
    foreach (committed[i]) begin
      next_pc = (i + 1 < committed.size()) ? committed[i+1].pc : end_pc;
      rvc = committed[i].insn[1:0] != 2'b11;
      predictor.commit_insn(committed[i].pc, committed[i].insn, rvc, next_pc);
    end
  endfunction

  // Instant-update model MPKI under one CTRL value
  function automatic real mpki_with(bit small_build, int unsigned ctrl);
    sq_ref_model reference = new(small_build);
    reference.set_enables(ctrl);
    run(reference);
    return reference.cond_mpki();
  endfunction

  // Lines of trace index, count, allocation edge and commit edge, after comment lines. Every
  // instruction of the trace must be covered exactly once. A line "start T" gives an injected
  // block start, and "reset E" the first edge after reset.
  function automatic bit load_timing(string path);
    int fd;
    int code;
    string line;
    int unsigned first;
    int unsigned count;
    longint unsigned at;
    cycles_t block;
    bit seen[];
    cycles = new[committed.size()];
    seen = new[committed.size()];
    starts = new[committed.size()];
    reset_known = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "start %d", first) == 1) begin
        if (first >= committed.size()) begin
          $fclose(fd);
          return 1'b0;
        end
        starts[first] = 1'b1;
        continue;
      end
      if ($sscanf(line, "reset %d", at) == 1) begin
        reset_edge  = at;
        reset_known = 1'b1;
        continue;
      end
      code = $sscanf(line, "%d %d %d %d", first, count, block.allocated, block.committed);
      if (code != 4 || first + count > committed.size()) begin
        $fclose(fd);
        return 1'b0;
      end
      for (int unsigned t = first; t < first + count; t++) begin
        if (seen[t]) begin
          $fclose(fd);
          return 1'b0;
        end
        seen[t]   = 1'b1;
        cycles[t] = block;
      end
    end
    $fclose(fd);
    foreach (seen[t]) if (!seen[t]) return 1'b0;
    return reset_known;
  endfunction

  function automatic string ratio_text(string program_name, sq_ref_model reference,
                                       sq_gshare_model gshare);
    if (!sq_ref_carries_ratio(program_name)) return "no ratio (random data)";
    if (gshare.cond_mispredicts() == 0) return "no gshare mispredicts";
    return $sformatf("ratio %0.3f", reference.cond_mpki() / gshare.cond_mpki());
  endfunction

  // One build over the loaded trace, instant and, with a timing file, timed
  function automatic bit measure(string program_name, bit small_build);
    string build = small_build ? "small" : "large";
    string key = {program_name, "-", build};
    sq_ref_model reference = new(small_build);
    sq_gshare_model gshare = new(small_build);
    sq_ref_model timed_reference = new(small_build);
    sq_gshare_model timed_gshare = new(small_build);
    bit timed = timing_files.exists(key);
    int unsigned all_on = (1 << (EnableLoop + 1)) - 1;
    sq_ref_addr_t next_pc;
    bit rvc;
    if (timed && !load_timing(timing_files[key])) begin
      $error("tb_ref_trace: timing file %s does not cover the trace of %s once, or has no %s",
             timing_files[key], program_name, "reset line");
      return 1'b0;
    end
    timed_reference.time_updates();
    timed_gshare.time_updates();
    if (timed) begin
      timed_reference.sweep_from(reset_edge);
      timed_gshare.sweep_from(reset_edge);
    end
    foreach (committed[i]) begin
      next_pc = (i + 1 < committed.size()) ? committed[i+1].pc : end_pc;
      rvc = committed[i].insn[1:0] != 2'b11;
      reference.commit_insn(committed[i].pc, committed[i].insn, rvc, next_pc);
      gshare.commit_insn(committed[i].pc, committed[i].insn, rvc, next_pc);
      if (timed) begin
        if (starts[i]) begin
          timed_reference.start_block();
          timed_gshare.start_block();
        end
        timed_reference.set_time(cycles[i].allocated, cycles[i].committed);
        timed_reference.commit_insn(committed[i].pc, committed[i].insn, rvc, next_pc);
        timed_gshare.set_time(cycles[i].allocated, cycles[i].committed);
        timed_gshare.commit_insn(committed[i].pc, committed[i].insn, rvc, next_pc);
      end
    end
    $display("REF-MPKI %-10s %-5s instant reference %7.3f gshare %7.3f %s (%0d insns, %0d %s)",
             program_name, build, reference.cond_mpki(), gshare.cond_mpki(), ratio_text(
             program_name, reference, gshare), reference.insns(), reference.cond_branches(),
             "branches");
    if (timed) begin
      $display("REF-MPKI %-10s %-5s timed   reference %7.3f gshare %7.3f %s (latency %0d, %s)",
               program_name, build, timed_reference.cond_mpki(), timed_gshare.cond_mpki(),
               ratio_text(program_name, timed_reference, timed_gshare),
               timed_reference.update_latency(), timing_files[key]);
    end
    $display("REF-TARGET %-10s %-5s instant return MPKI %0.3f, indirect MPKI %0.3f", program_name,
             build, reference.return_mpki(), reference.indirect_mpki());
    $display("REF-LPSC %-10s %-5s instant MPKI without loop %0.3f, %s %0.3f, %s %0.3f",
             program_name, build, mpki_with(small_build, all_on & ~(1 << EnableLoop)),
             "without corrector", mpki_with(small_build, all_on & ~(1 << EnableSc)),
             "without both",
             mpki_with(small_build, all_on & ~(1 << EnableLoop) & ~(1 << EnableSc)));
    $display("REF-LPSC %-10s %-5s instant loop right %0d, wrong %0d, held back %0d, %s %0d; %s",
             program_name, build, reference.lpsc.loop_right, reference.lpsc.loop_wrong,
             reference.lpsc.loop_held, "usefulness at the end", reference.lpsc.loop.useful,
             $sformatf("corrector inverted right %0d, wrong %0d", reference.lpsc.sc_invert_right,
                       reference.lpsc.sc_invert_wrong));
    return 1'b1;
  endfunction

  // Timing files are named program-build.timing, as the top-level rows write them
  function automatic void note_timing_files(string paths);
    int start = 0;
    string path;
    string key;
    for (int i = 0; i <= paths.len(); i++) begin
      if (i == paths.len() || paths[i] == ",") begin
        path  = paths.substr(start, i - 1);
        start = i + 1;
        if (path.len() == 0) continue;
        key = sq_ref_program_name(path);
        if (key.len() > 7 && key.substr(key.len() - 7, key.len() - 1) == ".timing") begin
          key = key.substr(0, key.len() - 8);
        end
        timing_files[key] = path;
      end
    end
  endfunction

  initial begin
    string traces;
    string path;
    string builds;
    string timings;
    int start;
    bit failed = 1'b0;
    if (!$value$plusargs("traces=%s", traces)) $fatal(1, "tb_ref_trace: no +traces=PATH[,PATH...]");
    if (!$value$plusargs("builds=%s", builds)) builds = "large,small";
    if ($value$plusargs("timings=%s", timings)) note_timing_files(timings);
    $display("REF-MPKI instant: every update before the next block; timed: updates %s %0d %s",
             "land", CommitToTableLatency, "cycles after commit, for programs with a timing file");
    start = 0;
    for (int i = 0; i <= traces.len(); i++) begin
      if (i == traces.len() || traces[i] == ",") begin
        path  = traces.substr(start, i - 1);
        start = i + 1;
        if (!load_trace(path)) begin
          $error("tb_ref_trace: cannot read trace %s", path);
          failed = 1'b1;
          continue;
        end
        if (builds != "small" && !measure(sq_ref_program_name(path), 1'b0)) failed = 1'b1;
        if (builds != "large" && !measure(sq_ref_program_name(path), 1'b1)) failed = 1'b1;
      end
    end
    if (failed) $fatal(1, "tb_ref_trace: a trace or timing file could not be read");
    $finish;
  end
endmodule
