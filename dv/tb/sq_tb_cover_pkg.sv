// Corner-case counters of the test plan and the end-of-run check of the ones a test must reach
package sq_tb_cover_pkg;
  import sq_tb_pkg::*;

  // CoverFenceIUopCache and the fill-buffer points are watched only when the design holds the
  // micro-op cache, whose monitor binds to it. A test that names a point that nothing watches fails.
  typedef enum int unsigned {
    CoverStraddleItlbMiss,
    CoverStraddleFault,
    CoverFenceIUopCache,
    CoverRedirectsMeetRefill,
    CoverRasOverflowMispredict,
    CoverUpdateMeetsRead,
    CoverStraddleRedirectAged,
    CoverFillWaitFenceI,
    CoverFillWaitEvict,
    CoverEdgeAfterWrongPath,
    CoverStubHit,
    CoverFusedEdgeLookup,
    CoverFusedEdgeRedirect,
    CoverMispredictRenamed,
    CoverReplayRenamed,
    CoverPredecodePartnerPending,
    CoverRestoreParked,
    CoverCommitPair,
    CoverCommitPairRedirect,
    CoverPcReadPair,
    CoverPcReadSame,
    CoverPcReadNext,
    CoverFenceIMeetsRedirect,
    CoverRedirectBurst2,
    CoverRedirectBurst3,
    CoverRedirectMeetsPredecode,
    CoverRedirectMeetsOverride,
    CoverRedirectSquashesS2,
    CoverRedirectMeetsAlloc,
    CoverRedirectMeetsFtqFull,
    CoverRedirectMeetsAged,
    CoverAgedAfterRedirect,
    CoverFenceIThenRedirect,
    CoverCases
  } sq_tb_cover_e;

  longint unsigned cover_hits[CoverCases];
  bit cover_watched[CoverCases];

  // Pre-decode redirects at the predictor's arbiter, for the delivery profile
  longint unsigned predecode_redirects;

  // Blocks that left F1 translated by an ITLB refill, by FTQ index
  bit block_after_tlb_miss[longint unsigned];

  // Rising edges counted at the falling edge before them, so every monitor of one rising edge
  // reads the same number
  longint unsigned cover_edge;

  // Edges that end cycle 2 of a back-end redirect to a straddling target, the cycle in which the
  // block after the target is due
  bit straddle_next_due[longint unsigned];

  // Edges that sampled a back-end redirect or an aged update, kept for the last few edges
  bit backend_edge[longint unsigned];
  bit aged_edge[longint unsigned];

  // Return-stack overflows not yet followed by a return mispredict
  bit ras_overflow_pending;
  time ras_overflow_first;
  time ras_overflow_counted;

  function automatic string sq_tb_cover_name(sq_tb_cover_e point);
    case (point)
      CoverStraddleItlbMiss: return "straddle_itlb_miss";
      CoverStraddleFault: return "straddle_fault";
      CoverFenceIUopCache: return "fence_i_uop_cache";
      CoverRedirectsMeetRefill: return "redirects_meet_refill";
      CoverRasOverflowMispredict: return "ras_overflow_mispredict";
      CoverUpdateMeetsRead: return "update_meets_read";
      CoverStraddleRedirectAged: return "straddle_redirect_aged";
      CoverFillWaitFenceI: return "fill_wait_fence_i";
      CoverFillWaitEvict: return "fill_wait_evict";
      CoverEdgeAfterWrongPath: return "edge_after_wrong_path";
      CoverStubHit: return "stub_hit";
      CoverFusedEdgeLookup: return "fused_edge_lookup";
      CoverFusedEdgeRedirect: return "fused_edge_redirect";
      CoverMispredictRenamed: return "even_mispredict_renamed";
      CoverReplayRenamed: return "even_replay_renamed";
      CoverPredecodePartnerPending: return "predecode_partner_pending";
      CoverRestoreParked: return "restore_parked";
      CoverCommitPair: return "commit_pair";
      CoverCommitPairRedirect: return "commit_pair_redirect";
      CoverPcReadPair: return "pc_read_pair";
      CoverPcReadSame: return "pc_read_same";
      CoverPcReadNext: return "pc_read_next";
      CoverFenceIMeetsRedirect: return "fence_i_meets_redirect";
      CoverRedirectBurst2: return "redirect_burst2";
      CoverRedirectBurst3: return "redirect_burst3";
      CoverRedirectMeetsPredecode: return "redirect_meets_predecode";
      CoverRedirectMeetsOverride: return "redirect_meets_override";
      CoverRedirectSquashesS2: return "redirect_squashes_s2";
      CoverRedirectMeetsAlloc: return "redirect_meets_alloc";
      CoverRedirectMeetsFtqFull: return "redirect_meets_ftq_full";
      CoverRedirectMeetsAged: return "redirect_meets_aged";
      CoverAgedAfterRedirect: return "aged_after_redirect";
      CoverFenceIThenRedirect: return "fence_i_then_redirect";
      default: return "unknown";
    endcase
  endfunction

  function automatic void sq_tb_cover_watch(sq_tb_cover_e point);
    cover_watched[point] = 1'b1;
  endfunction

  function automatic void sq_tb_cover_hit(sq_tb_cover_e point);
    cover_hits[point]++;
  endfunction

  function automatic int unsigned image_halfword(u64_t paddr);
    return int'((memory.read64(paddr) >> (8 * paddr[2:0])) & 'hffff);
  endfunction

  // A lui/addi or auipc/jalr pair that fuses, whose first instruction starts in the last halfword
  // of a packet and ends in the next packet of the same page, read from the memory image
  function automatic bit sq_tb_cover_fused_edge(u64_t paddr, int unsigned packet_bytes);
    int unsigned first;
    int unsigned second;
    sq_tb_expect_t fused;
    if (memory == null) return 0;
    if ((paddr & u64_t'(packet_bytes - 1)) != u64_t'(packet_bytes - 2)) return 0;
    if (((paddr + 2) & u64_t'((1 << sq_pkg::PageBits) - 1)) == 0) return 0;
    first = image_halfword(paddr) | (image_halfword(paddr + 2) << 16);
    if (first[1:0] != 2'b11) return 0;
    second = image_halfword(paddr + 4) | (image_halfword(paddr + 6) << 16);
    return sq_tb_fuse(first, 1'b0, second, second[1:0] != 2'b11, fused);
  endfunction

  // An overflow and a redirect in the same time step are ordered by time alone, so the count does
  // not depend on which monitor runs first. An overflow never pairs with a redirect of its own
  // time step.
  function automatic void sq_tb_cover_ras_clear();
    ras_overflow_pending = 1'b0;
    ras_overflow_first   = 0;
    ras_overflow_counted = 0;
  endfunction

  function automatic void sq_tb_cover_ras_overflow();
    if (ras_overflow_pending || $time <= ras_overflow_counted) return;
    ras_overflow_pending = 1'b1;
    ras_overflow_first   = $time;
  endfunction

  // Back-end mispredict of a return, in the cycle the front end takes it
  function automatic void sq_tb_cover_return_mispredict();
    if (!ras_overflow_pending || ras_overflow_first >= $time) return;
    cover_hits[CoverRasOverflowMispredict]++;
    ras_overflow_pending = 1'b0;
    ras_overflow_counted = $time;
  endfunction

  // A later redirect squashes the target path of an earlier one. The entry due at this edge stays
  // for the update monitors of the same edge.
  function automatic void sq_tb_cover_backend_redirect(bit straddling);
    longint unsigned stale[$];
    foreach (straddle_next_due[due]) if (due != cover_edge) stale.push_back(due);
    foreach (stale[i]) straddle_next_due.delete(stale[i]);
    if (straddling) straddle_next_due[cover_edge+2] = 1'b1;
  endfunction

  // An update queue holds an aged update at this edge, counted once per redirect
  function automatic void sq_tb_cover_aged_update();
    if (!straddle_next_due.exists(cover_edge)) return;
    cover_hits[CoverStraddleRedirectAged]++;
    straddle_next_due.delete(cover_edge);
  endfunction

  // A back-end redirect and an aged update at one edge, or the update one or two edges after the
  // redirect, in the cycles where S0 makes its read anyway. Either monitor may run first.
  function automatic void sq_tb_cover_edges_trim();
    longint unsigned stale[$];
    foreach (backend_edge[at]) if (at + 4 < cover_edge) stale.push_back(at);
    foreach (stale[i]) backend_edge.delete(stale[i]);
    stale.delete();
    foreach (aged_edge[at]) if (at + 4 < cover_edge) stale.push_back(at);
    foreach (stale[i]) aged_edge.delete(stale[i]);
  endfunction

  function automatic void sq_tb_cover_backend_edge();
    sq_tb_cover_edges_trim();
    backend_edge[cover_edge] = 1'b1;
    if (aged_edge.exists(cover_edge)) cover_hits[CoverRedirectMeetsAged]++;
  endfunction

  // Counted once per edge however many queues hold an aged update
  function automatic void sq_tb_cover_aged_edge();
    if (aged_edge.exists(cover_edge)) return;
    sq_tb_cover_edges_trim();
    aged_edge[cover_edge] = 1'b1;
    if (backend_edge.exists(cover_edge)) cover_hits[CoverRedirectMeetsAged]++;
    if (backend_edge.exists(cover_edge - 1) || backend_edge.exists(cover_edge - 2))
      cover_hits[CoverAgedAfterRedirect]++;
  endfunction

  // Names of the +cover=NAME[,NAME...] knob, or of +cover_none= with none set
  function automatic void sq_tb_cover_required(ref string required[$], input bit none = 1'b0);
    string list;
    int unsigned start;
    required.delete();
    if (none) begin
      if (!$value$plusargs("cover_none=%s", list)) return;
    end else if (!$value$plusargs("cover=%s", list)) begin
      return;
    end
    start = 0;
    for (int unsigned i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (i > start) required.push_back(list.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // One MEASURE line with every counter, then an error per required case that was not reached
  function automatic void sq_tb_cover_check(string make_target);
    string required[$];
    string line;
    string wanted;
    bit known;
    sq_tb_cover_required(required);
    line = "";
    for (int unsigned i = 0; i < CoverCases; i++) begin
      sq_tb_cover_e point = sq_tb_cover_e'(i);
      line = {line, (i == 0) ? "" : ", ", sq_tb_cover_name(point), " ",
              cover_watched[i] ? $sformatf("%0d", cover_hits[i]) : "n/a"};
    end
    wanted = "";
    foreach (required[r]) wanted = {wanted, (r == 0) ? "" : ",", required[r]};
    $display("MEASURE corner cases [%s]: %s; required: %s", make_target, line,
             (required.size() == 0) ? "none" : wanted);

    foreach (required[r]) begin
      known = 0;
      for (int unsigned i = 0; i < CoverCases; i++) begin
        if (required[r] != sq_tb_cover_name(sq_tb_cover_e'(i))) continue;
        known = 1;
        if (!cover_watched[i]) begin
          sq_tb_error($sformatf("cover point %s has no monitor in this testbench", required[r]));
        end else if (cover_hits[i] == 0) begin
          sq_tb_error($sformatf("cover point %s was not reached: %s", required[r],
                                "the test no longer hits its corner case"));
        end
      end
      if (!known) sq_tb_error($sformatf("unknown cover point %s in +cover", required[r]));
    end

    // +cover_none names counters that must not move in the run
    sq_tb_cover_required(required, 1'b1);
    foreach (required[r]) begin
      known = 0;
      for (int unsigned i = 0; i < CoverCases; i++) begin
        if (required[r] != sq_tb_cover_name(sq_tb_cover_e'(i))) continue;
        known = 1;
        if (!cover_watched[i]) begin
          sq_tb_error($sformatf("cover point %s has no monitor in this testbench", required[r]));
        end else if (cover_hits[i] != 0) begin
          sq_tb_error($sformatf("cover point %s counted %0d, where the row allows none",
                                required[r], cover_hits[i]));
        end
      end
      if (!known) sq_tb_error($sformatf("unknown cover point %s in +cover_none", required[r]));
    end
  endfunction

endpackage
