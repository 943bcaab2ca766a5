// Micro-op queue testbench against a list model of the head row and the body
module tb;
  import sq_pkg::*;

  parameter bit Small = 1'b0;
  parameter int unsigned InScale = 1;
  parameter int unsigned Cycles = 40000;

  localparam sq_cfg_t Cfg = Small ? SqSmallCfg : SqLargeCfg;
  localparam int unsigned Width = Cfg.DecodeWidth;
  localparam int unsigned InWidth = Width * InScale;
  localparam int unsigned Entries = Cfg.FtqEntries;
  localparam int unsigned BodyDepth = Cfg.UopqEntries - Width;
  localparam int Halfwords = Cfg.FetchBytes / 2;

  // DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic [InWidth-1:0] in_valid_i;
  sq_uop_t [InWidth-1:0] in_uop_i;
  logic in_ready_o;
  logic in_hold_i;
  logic [InWidth-1:0] hit_valid_i;
  sq_uop_t [InWidth-1:0] hit_uop_i;
  logic hit_ready_o;
  sq_redirect_t redirect_i;
  sq_ftq_idx_t ftq_head_i;
  logic alloc_valid_i;
  sq_ftq_idx_t alloc_idx_i;
  logic s2_valid_i;
  sq_ftq_idx_t s2_idx_i;
  logic [Width-1:0] out_valid_o;
  sq_uop_t [Width-1:0] out_uop_o;
  logic out_ready_i;
  logic [4:0] delivered_o;

  sq_uopq #(
      .Cfg     (Cfg),
      .InWidth (InWidth),
      .HitWidth(InWidth)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_hold_i ? '0 : in_valid_i),
      .in_uop_i    (in_uop_i),
      .in_ready_o  (in_ready_o),
      .hit_valid_i (hit_valid_i),
      .hit_uop_i   (hit_uop_i),
      .hit_ready_o (hit_ready_o),
      .redirect_i  (redirect_i),
      .ftq_head_i   (ftq_head_i),
      .alloc_valid_i(alloc_valid_i),
      .alloc_idx_i  (alloc_idx_i),
      .s2_valid_i   (s2_valid_i),
      .s2_idx_i     (s2_idx_i),
      .probe_idx_i  ('0),
      .probe_held_o (),
      .trim_valid_i (1'b0),
      .trim_end_i   ('0),
      .out_valid_o  (out_valid_o),
      .out_uop_o    (out_uop_o),
      .out_ready_i  (out_ready_i),
      .delivered_o  (delivered_o)
  );

  always #5 clk_i = ~clk_i;

  // A held row is a micro-op cache hit and goes to the hit port
  logic accepted;

  assign hit_valid_i = in_hold_i ? in_valid_i : '0;
  assign hit_uop_i = in_uop_i;
  assign accepted = in_hold_i ? (hit_ready_o && hit_valid_i[0]) : (in_ready_o && in_valid_i[0]);

  // Redirect kill rule
  function automatic bit ref_kill(input sq_redirect_t redirect, input int head, input sq_uop_t uop);
    int entry_age;
    int redirect_age;
    if (!redirect.valid) return 0;
    entry_age = (int'(uop.ftq_idx) - head + Entries) % Entries;
    redirect_age = (int'(redirect.ftq_idx) - head + Entries) % Entries;
    if (redirect.src == SqSrcOverride) return entry_age >= redirect_age;
    if (redirect.src != SqSrcBackend) return 0;
    if (entry_age != redirect_age) return entry_age > redirect_age;
    if (redirect.kind == SqRedirReplay || redirect.kind == SqRedirTrap)
      return int'(uop.offset) >= int'(redirect.offset);
    return int'(uop.offset) > int'(redirect.offset);
  endfunction

  // Model
  sq_uop_t head_row[$];
  sq_uop_t body[$];
  bit live;

  // BPU model: a block allocated in S0 is in S1 in the next cycle and reported by S2 in the one
  // after, unless a redirect comes first. Allocation runs ahead of fetch by up to a whole FTQ.
  // A hit row of the block in S1 waits in the body until S2 reports it.
  int alloc_last;
  bit s1_valid;
  int s1_idx;
  bit s2_stage_valid;
  int s2_stage_idx;
  int held[$];
  sq_uop_t last_written;
  bit written_any;
  int holds;
  int releases;

  function automatic bit is_held(input int idx);
    foreach (held[i]) if (held[i] == idx) return 1;
    return 0;
  endfunction

  // Micro-op stream in program order
  int block;
  int next_offset;
  int head;
  sq_uop_t last_delivered;
  bit delivered_any;
  sq_uop_t pending[$];

  function automatic int age(input int idx);
    return (idx - head + Entries) % Entries;
  endfunction

  function automatic bit next_uop(output sq_uop_t uop);
    int length;
    length = $urandom_range(1, 4);
    if (next_offset + length - 1 > Halfwords - 1 || $urandom_range(0, 5) == 0) begin
      // Stall rather than run past the FTQ's span
      if (age((block + 1) % Entries) >= Entries - 2) return 0;
      block = (block + 1) % Entries;
      next_offset = $urandom_range(0, 3) - 1;
    end
    uop = $bits(sq_uop_t)'({$urandom(), $urandom(), $urandom()});
    uop.ftq_idx = sq_ftq_idx_t'(block);
    uop.offset = sq_offset_t'(next_offset);
    uop.len_hw = 3'(length);
    uop.cls = sq_uop_class_e'($urandom_range(0, SqUopException));
    uop.exc = sq_exc_e'($urandom_range(0, 3));
    next_offset += length;
    return 1;
  endfunction

  function automatic void new_pending();
    int count;
    sq_uop_t uop;
    count = $urandom_range(0, 4) == 0 ? InWidth : $urandom_range(1, InWidth);
    pending.delete();
    for (int i = 0; i < count; i++) begin
      if (!next_uop(uop)) break;
      pending.push_back(uop);
    end
  endfunction

  // Pick a redirect point inside the queue, the pending row, or at the last delivered micro-op
  int redirects;
  int partial_kills;
  int full_flushes;
  int head_row_cuts;
  int resets;

  function automatic sq_redirect_t rand_redirect();
    sq_redirect_t redirect;
    sq_uop_t pool[$];
    sq_uop_t named;
    int pick;
    redirect = '0;
    pick = $urandom_range(0, 99);
    if (pick >= 5) return redirect;
    redirect.valid = 1'b1;
    redirect.taken = $urandom_range(0, 1);
    redirect.target = sq_vaddr_t'({$urandom(), $urandom()});
    redirect.kind = sq_redir_kind_e'($urandom_range(0, 3));
    redirect.src = (pick < 3) ? SqSrcBackend : (pick < 4) ? SqSrcOverride : SqSrcPredecode;
    pool = {head_row, body, pending};
    if (redirect.src == SqSrcPredecode) begin
      // Pre-decode names the youngest block, whose S2 result is already in
      if (held.size() != 0) begin
        redirect.valid = 1'b0;
        return redirect;
      end
      redirect.ftq_idx = sq_ftq_idx_t'(block);
      redirect.offset  = sq_offset_t'($urandom_range(0, Halfwords) - 1);
    end else if (delivered_any && (pool.size() == 0 || $urandom_range(0, 2) == 0)) begin
      redirect.ftq_idx = last_delivered.ftq_idx;
      redirect.offset  = last_delivered.offset;
    end else if (pool.size() != 0) begin
      named = pool[$urandom_range(0, pool.size()-1)];
      redirect.ftq_idx = named.ftq_idx;
      redirect.offset = ($urandom_range(0, 3) == 0) ?
          sq_offset_t'($urandom_range(0, Halfwords) - 1) : named.offset;
    end else begin
      redirect.valid = 1'b0;
    end
    // A redirect never names a block younger than one still waiting for S2
    if (held.size() != 0 && age(int'(redirect.ftq_idx)) > age(held[0])) redirect.valid = 1'b0;
    return redirect;
  endfunction

  // Commit point: never past the last delivered micro-op or the oldest one still queued
  function automatic void advance_head();
    int limit;
    if (delivered_any) limit = last_delivered.ftq_idx;
    else if (head_row.size() != 0) limit = head_row[0].ftq_idx;
    else if (body.size() != 0) limit = body[0].ftq_idx;
    else if (pending.size() != 0) limit = pending[0].ftq_idx;
    else limit = block;
    if ($urandom_range(0, 3) == 0) head = limit;
  endfunction

  int errors;
  int delivered_total;
  int written_total;
  int held_full;
  int stalls;
  int max_occupancy;

  task automatic check_outputs();
    logic [Width-1:0] exp_valid;
    int exp_delivered;
    bit exp_ready;
    exp_valid = '0;
    foreach (head_row[i]) exp_valid[i] = 1'b1;
    exp_ready = live && (body.size() <= BodyDepth - InWidth);
    if (hit_ready_o !== (exp_ready && held.size() < 2)) begin
      $error("hit_ready_o %b with %0d blocks held (body %0d)", hit_ready_o, held.size(), body.size());
      errors++;
    end
    exp_delivered = (out_ready_i && head_row.size() != 0) ? head_row.size() : 0;
    if (in_ready_o !== exp_ready) begin
      $error("in_ready_o %b, expected %b (body %0d)", in_ready_o, exp_ready, body.size());
      errors++;
    end
    if (out_valid_o !== exp_valid) begin
      $error("out_valid_o %b, expected %b", out_valid_o, exp_valid);
      errors++;
    end
    if (delivered_o !== 5'(exp_delivered)) begin
      $error("delivered_o %0d, expected %0d", delivered_o, exp_delivered);
      errors++;
    end
    foreach (head_row[i]) begin
      if (out_uop_o[i] !== head_row[i]) begin
        $error("lane %0d: block %0d offset %0d insn %08h, expected block %0d offset %0d insn %08h",
               i, out_uop_o[i].ftq_idx, int'($signed(out_uop_o[i].offset)), out_uop_o[i].insn,
               head_row[i].ftq_idx, int'($signed(head_row[i].offset)), head_row[i].insn);
        errors++;
      end
    end
  endtask

  // One cycle of the model, in the order the queue applies it
  function automatic void model_step(input sq_redirect_t redirect, input int commit_head,
                                     input bit s2_valid, input int s2_idx, input bit in_hold);
    sq_uop_t rest[$];
    sq_uop_t incoming[$];
    int still[$];
    bit hold;
    bit cut;
    int kept;
    int ready_limit;
    hold = head_row.size() != 0 && !out_ready_i;

    // Releases
    foreach (held[i]) begin
      sq_uop_t probe;
      probe = '0;
      probe.ftq_idx = sq_ftq_idx_t'(held[i]);
      probe.offset = sq_offset_t'(-1);
      if (redirect.valid && redirect.src == SqSrcBackend && int'(redirect.ftq_idx) == held[i])
        continue;
      if (ref_kill(redirect, commit_head, probe)) continue;
      if (s2_valid && s2_idx == held[i]) begin
        releases++;
        continue;
      end
      if (redirect.valid && int'(redirect.ftq_idx) == held[i]) continue;
      still.push_back(held[i]);
    end
    held = still;

    // Micro-ops that leave in the cycle of a redirect that squashes them never commit
    if (out_ready_i && head_row.size() != 0) begin
      delivered_total += head_row.size();
      foreach (head_row[i]) begin
        if (!ref_kill(redirect, commit_head, head_row[i])) begin
          last_delivered = head_row[i];
          delivered_any  = 1'b1;
        end
      end
      head_row.delete();
    end

    if (accepted) begin
      for (int i = 0; i < InWidth; i++) if (in_valid_i[i]) incoming.push_back(in_uop_i[i]);
      written_total += incoming.size();
      if (in_hold && !ref_kill(
              redirect, commit_head, incoming[0]
          ) && !redirect.valid && s1_valid && int'(incoming[0].ftq_idx) == s1_idx) begin
        held.push_back(incoming[0].ftq_idx);
        holds++;
      end
    end
    rest = {body, incoming};

    // A hit row reaches the head row one cycle after it is written at the earliest
    ready_limit = in_hold ? body.size() : rest.size();

    // Truncate at the first killed micro-op
    cut  = 1'b0;
    kept = head_row.size();
    foreach (head_row[i]) begin
      if (ref_kill(redirect, commit_head, head_row[i])) begin
        kept = i;
        cut  = 1'b1;
        break;
      end
    end
    if (cut) begin
      head_row_cuts++;
      while (head_row.size() > kept) void'(head_row.pop_back());
      rest.delete();
    end
    kept = rest.size();
    foreach (rest[i]) begin
      if (ref_kill(redirect, commit_head, rest[i])) begin
        kept = i;
        cut  = 1'b1;
        break;
      end
    end
    while (rest.size() > kept) void'(rest.pop_back());
    if (cut) begin
      if (head_row.size() + rest.size() == 0) full_flushes++;
      else partial_kills++;
    end

    if (hold) begin
      body = rest;
    end else begin
      while (head_row.size() < Width && rest.size() != 0 && ready_limit != 0 && !is_held(
          rest[0].ftq_idx
      )) begin
        head_row.push_back(rest.pop_front());
        ready_limit--;
      end
      body = rest;
    end
  endfunction

  // A hit row is one block, and only a block that S2 has not reported yet can wait
  function automatic bit one_block();
    foreach (pending[i]) if (pending[i].ftq_idx != pending[0].ftq_idx) return 0;
    return pending.size() != 0;
  endfunction

  // The BPU runs a whole FTQ ahead while the oldest block waits for a refill, so S2's last report
  // lies two entries behind that block modulo the FTQ size. The block then hits and is not in S1,
  // so its row must reach the port within three cycles instead of waiting for an S2 report.
  task automatic directed_wrap();
    sq_uop_t uop;
    bit seen;
    rst_ni = 1'b0;
    in_valid_i = '0;
    in_hold_i = 1'b0;
    redirect_i = '0;
    ftq_head_i = '0;
    out_ready_i = 1'b1;
    alloc_valid_i = 1'b0;
    s2_valid_i = 1'b0;
    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;
    @(posedge clk_i);
    for (int cycle = 0; cycle < Entries + 1; cycle++) begin
      #1;
      alloc_valid_i = cycle < Entries - 1;
      alloc_idx_i = sq_ftq_idx_t'(cycle);
      s2_valid_i = cycle >= 2 && cycle < Entries + 1;
      s2_idx_i = sq_ftq_idx_t'(cycle - 2);
      @(posedge clk_i);
    end
    #1;
    alloc_valid_i = 1'b0;
    s2_valid_i = 1'b0;
    uop = '0;
    uop.ftq_idx = '0;
    uop.len_hw = 3'd2;
    uop.insn = 32'h0000_0013;
    in_uop_i = '0;
    in_uop_i[0] = uop;
    in_valid_i = '0;
    in_valid_i[0] = 1'b1;
    in_hold_i = 1'b1;
    @(negedge clk_i);
    if (hit_ready_o !== 1'b1) begin
      $error("wrap: hit row refused");
      errors++;
    end
    @(posedge clk_i);
    #1;
    in_valid_i = '0;
    in_hold_i = 1'b0;
    seen = 1'b0;
    for (int cycle = 0; cycle < 3 && !seen; cycle++) begin
      @(negedge clk_i);
      seen = out_valid_o[0] === 1'b1 && out_uop_o[0] === uop;
      @(posedge clk_i);
    end
    if (!seen) begin
      $error("wrap: hit row of block 0 still waits for S2, which reported it a whole FTQ earlier");
      errors++;
    end
  endtask

  initial begin
    sq_redirect_t redirect;
    int reset_left;
    int out_mode;

    block = 0;
    next_offset = 0;
    head = 0;
    live = 1'b0;
    delivered_any = 1'b0;
    in_valid_i = '0;
    in_uop_i = '0;
    in_hold_i = 1'b0;
    s2_valid_i = 1'b0;
    s2_idx_i = '0;
    alloc_valid_i = 1'b0;
    alloc_idx_i = '0;
    alloc_last = Entries - 1;
    s1_valid = 1'b0;
    s1_idx = 0;
    s2_stage_valid = 1'b0;
    s2_stage_idx = 0;
    redirect_i = '0;
    ftq_head_i = '0;
    out_ready_i = 1'b0;
    reset_left = 0;
    out_mode = 0;

    #1 rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // Stimulus, just after the edge
      if (reset_left == 0 && cycle > 100 && $urandom_range(0, 3999) == 0) begin
        rst_ni = 1'b0;
        head_row.delete();
        body.delete();
        held.delete();
        written_any = 1'b0;
        alloc_last = Entries - 1;
        s1_valid = 1'b0;
        s2_stage_valid = 1'b0;
        live = 1'b0;
        resets++;
        reset_left = $urandom_range(1, 4);
      end
      if (cycle % 500 == 0) out_mode = $urandom_range(0, 3);
      if (pending.size() == 0) new_pending();
      advance_head();
      redirect   = rand_redirect();
      in_valid_i = '0;
      in_uop_i   = '0;
      if ($urandom_range(0, 5) != 0) begin
        foreach (pending[i]) begin
          in_valid_i[i] = 1'b1;
          in_uop_i[i]   = pending[i];
        end
      end
      // Back-end modes: always ready, mostly ready, mostly stalled, bursts
      case (out_mode)
        0: out_ready_i = 1'b1;
        1: out_ready_i = $urandom_range(0, 3) != 0;
        2: out_ready_i = $urandom_range(0, 3) == 0;
        default: out_ready_i = (cycle / 16) % 2 == 0;
      endcase
      redirect_i = redirect;
      ftq_head_i = sq_ftq_idx_t'(head);

      // Allocation never trails the block being written and stays inside the FTQ
      if (age(alloc_last) < age(block) || age(alloc_last) == Entries - 1) begin
        alloc_last = (block + Entries - 1) % Entries;
      end
      alloc_idx_i = sq_ftq_idx_t'((alloc_last + 1) % Entries);
      alloc_valid_i = !redirect.valid && age(alloc_last) < Entries - 2 &&
          $urandom_range(0, 2) != 0;
      s2_idx_i = sq_ftq_idx_t'(s2_stage_idx);
      s2_valid_i = s2_stage_valid &&
          (!redirect.valid || int'(redirect.ftq_idx) == s2_stage_idx);

      // A held row is a whole block from the micro-op cache. While a block waits, only such rows
      // of the next blocks follow it, as in the design.
      begin
        bit fresh;
        bit in_window;
        fresh = one_block() && (!written_any || pending[0].ftq_idx != last_written.ftq_idx);
        in_window = fresh && !redirect.valid && s1_valid && int'(pending[0].ftq_idx) == s1_idx;
        in_hold_i = fresh && held.size() < 2 && (held.size() != 0 || $urandom_range(0, 1) == 0);
        if (held.size() != 0 && !(in_hold_i && in_window)) in_valid_i = '0;
      end

      // Checks, mid-cycle
      @(negedge clk_i);
      if (!rst_ni) begin
        if (in_ready_o !== 1'b0 || out_valid_o !== '0 || delivered_o !== '0) begin
          $error("handshake active during reset");
          errors++;
        end
        @(posedge clk_i);
        reset_left--;
        if (reset_left == 0) begin
          #1 rst_ni = 1'b1;
          block = 0;
          head = 0;
          next_offset = 0;
          delivered_any = 1'b0;
          pending.delete();
        end else begin
          #1;
        end
        continue;
      end
      check_outputs();
      if (!accepted && in_valid_i[0]) stalls++;
      if (head_row.size() == Width && !out_ready_i) held_full++;
      if (head_row.size() + body.size() > max_occupancy)
        max_occupancy = head_row.size() + body.size();

      // Model update at the edge
      @(posedge clk_i);
      if (accepted) begin
        last_written = pending[pending.size()-1];
        written_any  = 1'b1;
        // The block of a held row is complete
        if (in_hold_i) next_offset = Halfwords;
        pending.delete();
      end
      model_step(redirect, int'(ftq_head_i), s2_valid_i, int'(s2_idx_i), in_hold_i);
      live = 1'b1;
      s2_stage_valid = s1_valid && !redirect.valid;
      s2_stage_idx = s1_idx;
      s1_valid = alloc_valid_i;
      s1_idx = int'(alloc_idx_i);
      if (alloc_valid_i) alloc_last = int'(alloc_idx_i);
      if (redirect.valid) alloc_last = int'(redirect.ftq_idx);
      if (redirect.valid) begin
        redirects++;
        if (redirect.src != SqSrcPredecode) begin
          block = (redirect.src == SqSrcOverride) ? redirect.ftq_idx :
              (int'(redirect.ftq_idx) + 1) % Entries;
          next_offset = $urandom_range(0, Halfwords / 2);
          pending.delete();
        end
      end
      #1;
    end

    directed_wrap();

    if (partial_kills < 20 || full_flushes < 20 || head_row_cuts < 5 || resets < 3 ||
        stalls < 100 || max_occupancy < BodyDepth || holds < 100 || releases < 50) begin
      $error("thin stimulus: partial %0d flush %0d head cuts %0d resets %0d stalls %0d max %0d held %0d released %0d",
             partial_kills, full_flushes, head_row_cuts, resets, stalls, max_occupancy, holds,
             releases);
      errors++;
    end
    $display(
        "uopq %s in %0d: written %0d delivered %0d, redirects %0d (partial %0d, flush %0d, head cut %0d), max %0d, resets %0d, held %0d, released %0d, errors %0d",
        Small ? "small" : "large", InWidth, written_total, delivered_total, redirects,
        partial_kills, full_flushes, head_row_cuts, max_occupancy, resets, holds, releases, errors);
    if (errors != 0) $fatal(1, "micro-op queue test failed");
    $display("PASS");
    $finish;
  end

endmodule
