Design review
=============

The architecture plan was reviewed before any RTL was written, by reviewers who had no part in it
and who worked concrete cases through it. A second review of the plan against the requirements
followed, and the plan of TAGE, the history, the return stack and the indirect predictor had a
review of its own before those units were written. Each row below is a case that held against the plan, the fix that the design carries,
and the test or run that covers it. Unit tests are rows of ``dv/unit/tests.list`` and top-level
tests rows of ``dv/tests/list``, all run by ``make test``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - After a redirect the target block enters fetch with the micro-BTB's end. S2 then overrides
       it while fetch holds it and reuses the FTQ indices of the younger blocks, so a wrong stream
       is delivered and no redirect comes.
     - high
     - An override of a block that fetch holds flushes everything younger from every fetch stage.
       The block itself takes the final prediction if it sits in the F2 register, and is flushed
       and fetched again from F0 or F1 otherwise. Micro-ops of a block are released only after its
       S2 result (with the micro-op cache).
     - FTQ unit test (overrides with rewind, about 450 a run); every top-level run checks the
       stream while overrides occur (REDIR_OVERRIDE); ``uop_override``, ``uop_override_small``
       (overrides of targets served by the micro-op cache); micro-op queue unit test (S2 hold)
   * - R2
     - A 32-bit instruction straddles two packets; the later block misses the micro-op cache or
       follows a pre-decode redirect and decodes the second half as an instruction.
     - high
     - The pending first half is boundary state, handed on only when the next block starts at the
       following packet base after a block that ran to its packet end, also across a pre-decode
       redirect.
     - top-level ``straddle``, ``straddle_small``, ``straddle_sv39``; pre-decode unit test
       (pending-half cases, false hit before an edge instruction); ``uop_edge``,
       ``uop_edge_small`` (a packet entered at a second half, by a jump and with a half pending)
   * - R3
     - A micro-op line filled under one prediction is hit under another and loses or adds
       micro-ops.
     - high
     - Lines record start and end offsets; a hit delivers up to the current predicted end.
     - ``uop_flip``, ``uop_flip_small`` (directions flip on blocks held in the micro-op cache);
       micro-op cache unit test
   * - R4
     - With the FTQ full, the PC port gives the oldest block as the youngest block's next PC, and
       a taken back edge to it raises no redirect.
     - high
     - The PC port and the fetch request return the S0 PC as the youngest entry's next PC.
     - FTQ unit test, directed case (full queue on a loop, commit stalled)
   * - R5
     - One line of eight micro-ops per cycle cannot reach 90 % delivery on compressed loops.
     - high
     - A block takes up to two lines read together, and the queue takes up to twice the decode
       width.
     - delivery on ``loop_rvc``, ``loop_full``, the three C loop kernels and ``uop_quiet`` in both
       builds (all meet 90 % but ``uop_quiet`` in the large build, whose blocks average 7.17
       micro-ops: see the known issues)
   * - R6
     - A function called from two sites is overridden on every return.
     - medium
     - The return stack is updated in S0 from the micro-BTB and repaired at an override.
     - ``twosite``, ``twosite_small`` (about 20 back-end redirects a run, no override storm)
   * - R7
     - A third CFI in a block is never in the BTB, which sets a floor of mispredictions.
     - high
     - BTB entries record the cut, and pre-decode cuts a block with a third CFI after the second.
     - top-level ``threebr``, ``threebr_small``; pre-decode unit test (cut cases)
   * - R8
     - Updates never win the single port of a bank that prediction reads every cycle, and an
       in-order queue drops many.
     - high
     - Banked arrays, a no-change filter, out-of-order issue across rows, a bank taken after
       eight cycles of waiting, drops counted.
     - BTB and bimodal unit tests (steal after eight cycles with exactly one refused read, drops
       only at a full queue); UPDATE_DROP read in every top-level run
   * - R9
     - The flop budget and the 4,096-bit limit of flop arrays are exceeded.
     - medium
     - Rebalanced budget; every flop field of the FTQ is its own array.
     - ``make synth`` (flop counts in the README)
   * - R10
     - Micro-op cache lookups and fills both need the single port every cycle.
     - medium
     - Build mode after a miss; a one-line fill buffer, which a waiting lookup lets through.
     - ``loop_rvc`` (built on the first pass, served from the micro-op cache after); micro-op cache
       unit test
   * - R11
     - fence.i while old bytes are in the pipeline, or a new miss merges with a refill that
       fence.i discarded.
     - high
     - Nothing is filled or installed from fence.i to the next back-end redirect; a discarded
       MSHR never matches; a clear beats a set.
     - fetch unit test (fence.i with a refill in flight, fence.i on a last beat); top-level
       ``smc``, ``smc_small``, ``smc_uop``, ``smc_uop_small`` with the counter
       ``fence_i_uop_cache``
   * - R12
     - A TLB response that crosses sfence.vma installs old permissions.
     - high
     - The outstanding request is marked stale, its response dropped and the request sent again.
     - fetch unit test (walk delayed across sfence.vma that removes execute, and across an ASID
       change); top-level ``sv39``, ``sv48_small``, ``straddle_sv39``
   * - R13
     - A next-line prefetch crosses into an untranslated page.
     - high
     - Prefetch stays within the page of the ITLB entry.
     - fetch unit test (miss on the last line of a 4 KiB page and of a 2 MiB page, no request)
   * - R14
     - The 4-cycle micro-op cache budget has no slack.
     - note
     - The checkpoint read is addressed from the redirect port; no stage may be added.
     - redirect penalty measured in every top-level run, split by whether the target's own block
       hit the micro-op cache or the instruction cache; ``penalty``, ``uop_extend``, ``uop_stub``
       and ``uop_straddle`` reach at most 4 in both builds

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - covered by
   * - a straddling instruction whose second half misses the ITLB, and whose second page faults
     - ``straddle_sv39``, ``straddle_sv39_small`` (pages without execute permission, slow walks),
       which must count ``straddle_itlb_miss``; ``straddle_nx``, ``straddle_nx_small`` (every
       code page revoked at first), which must also count ``straddle_fault``
   * - fence.i while the modified code is cached
     - ``smc``, ``smc_small``, ``smc_uop``, ``smc_uop_small``, which must count
       ``fence_i_uop_cache``
   * - a back-end redirect in the same cycle as a pre-decode redirect and a refill
     - ``bigloop``, ``bigloop_small`` (code larger than the cache, more jumps than BTB entries);
       they must count ``redirects_meet_refill``, the cycles of the cover point
       ``c_redirects_meet_refill`` (9 and 1 today)
   * - return-stack overflow in deep recursion, then a mispredict
     - ``recurse``, ``recurse_small``, ``deeprec``, ``deeprec_small``, which must count
       ``ras_overflow_mispredict``; the return-stack checker compares the stack after every repair;
       ``ras_off_overflow`` and its small row, which must not count it with the return stack
       disabled
   * - an update colliding with a prediction read in the same SRAM bank
     - BTB and bimodal unit tests (R8); ``sort``, ``sort_small``, ``backpressure`` and
       ``backpressure_small``, which must count ``update_meets_read``
   * - reset in mid-traffic with reads outstanding, and an access in the first cycle after
     - ``reset``, ``reset_small``; fetch and FTQ unit tests

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A false BTB hit on a block served from the micro-op cache skips pre-decode and loses
       instructions, and the FTQ keeps an old pre-decode summary.
     - high
     - Lines store the pre-decode summary; a hit writes it to the FTQ and applies the pre-decode
       check before release.
     - ``uop_falsehit``, ``uop_falsehit_small``; micro-op cache unit test
   * - S2
     - An ITLB entry filled in machine mode or Bare mode hits a translated fetch, or the reverse.
     - high
     - Entries are tagged with the effective translation mode and machine mode, and hit only in
       the same context.
     - fetch unit test (directed machine-mode and Bare entries against translated fetches)
   * - S3
     - A micro-op line decoded without a pending first half hits when one is pending.
     - high
     - Lines record the pending state at their start, and a hit requires it to match.
     - ``uop_edge``, ``uop_edge_small``; micro-op cache unit test
   * - S4
     - A micro-op fill in flight survives fence.i or an I-cache eviction and installs old code.
     - high
     - Invalidations and fence.i also cancel the fill buffer and blocks between the cache read and
       the fill.
     - ``uop_evict``, ``smc_uop`` and their small rows; the inclusion checker in every
       top-level run; micro-op cache unit test
   * - S5
     - fence.i at the end of a block whose successor misses can deadlock, because a replay would
       have to name an undelivered instruction; a trap after fence.i never ends the stop.
     - high
     - The Restart redirect keeps the named fence.i and restarts after it; any back-end redirect
       ends the stop.
     - top-level ``smc``, ``smc_small`` (fence.i ended by Restart); fetch unit test (any
       back-end redirect ends the window)
   * - S6
     - An S2 override of the redirect target refetches it and breaks both redirect limits.
     - medium
     - A block that S2 finishes while it sits in the F2 register takes the final prediction there,
       and an override keeps it instead of fetching it again. An override of a block that the
       micro-op cache served keeps its micro-ops when the final end is not past the served end.
     - redirect penalty in every top-level run; ``uop_override``, ``uop_override_small``. The
       micro-op cache path still refetches a block whose final end is longer (known issues)

Review of the predictor plan
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R15
     - In a one-block loop S0 reads the same bank every cycle, so a queued update only gets in by
       taking the bank after its wait. The prediction of that cycle then sees a BTB or bimodal
       miss, S2 overrides to fall-through, the back end mispredicts, and the commit queues the
       next update, so the loop mispredicts every few cycles for as long as it runs.
     - high
     - An aged update holds S0 for one cycle, in which no prediction read is made, so no
       prediction ever sees a partial read.
     - ``loop_one``, ``loop_one_small`` (24 and 10 mispredicts against the reference model's 27
       and 10 with its reset sweep, checked by ``+mpki_check=model``; a repeating mispredict would
       show a count near the loop's 4,000 passes); update-queue, TAGE and indirect unit tests;
       ``update_meets_read`` counts the held cycles
   * - R16
     - Several iterations of a block that missed the BTB commit before the first write lands, and
       each picks a victim way, so one set holds the block twice.
     - medium
     - Every BTB update reads its set and writes the way that holds the block's tag with a valid
       slot, else the hit way or a pseudo-random victim. Updates of one set stay in order in the
       queue, so a later miss of the same block finds the earlier one's write.
     - ``btb_repeat`` and its small row (122 and 126 second copies before the fix); the BTB copy
       check of every top-level row; ``btb_large``, ``btb_small``; the assertion that a lookup
       matches at most one way
   * - R17
     - A TAGE or indirect table whose bank an update took looks free at allocation, and the
       allocation overwrites the trained entry that would have been the provider.
     - medium
     - Removed with R15: no prediction read is refused. A table that made no read has no provider
       and no free entry in the metadata.
     - TAGE and indirect unit tests
   * - R18
     - The history buffer is not cleared at reset, so after a reset in mid-traffic the folds
       differ from the specification's function of the history.
     - medium
     - Reset clears the buffer, the pointer and the folds.
     - history checker in every top-level run, ``reset``, ``reset_small``, ``reset_deep``,
       ``reset_deep_small``
   * - R19
     - A call patched into a tail call keeps its BTB kind: pre-decode finds the right target and
       raises nothing, and the return stack keeps a wrong push.
     - medium
     - Pre-decode also redirects when the return-stack action of the taken end differs from the
       predicted kind's, and only history and return stack are restored.
     - return-stack checker in every top-level run; ``smc``, ``uop_falsehit``
   * - R20
     - The useful-bit aging clear races a queued read-modify-write of the same row and erases a
       fresh allocation.
     - medium
     - The aging clear goes through each table's update queue as a row entry, so the same-row
       order holds.
     - TAGE unit test (the walk covers every row once, under commit traffic)
   * - R21
     - A back-end redirect names a micro-op that an earlier redirect squashed, and the FTQ
       restores from a checkpoint that was not written.
     - medium
     - The interface states that the back end never names a squashed micro-op.
     - back-end model (resolves only live micro-ops)
   * - R22
     - The history, return-stack and checkpoint flops come to 1,537 bits in the small build
       against the plan's line of 1.5 Kbit.
     - medium
     - Kept: the line is the plan's, and the small build's total stays under 24 Kbit.
     - ``make synth`` flop count
   * - R23
     - The update-queue throughput sentence does not hold: one row retires at most one update
       per three cycles, and a one-block loop drops redundant updates.
     - note
     - The specification gives the access arithmetic instead, and drops are reported, not
       bounded, except for the bank loop.
     - ``bankloop``, ``bankloop_small`` (no bimodal drop); drops reported in every run

Review of the micro-op cache rest and the update filter
-------------------------------------------------------

The micro-op cache changed in this round (a hit that S2 lengthens or whose line is short keeps its
served part and fetches the rest, the return-stack check of a hit, the lookup of the block after a
hit, and blocks whose edge instruction starts in the previous line), and so did the TAGE
allocation, the bimodal update filter and the refill hold after a back-end redirect. Two reviewers
who had no part in the changes worked cases through the specification alone. A finding that the
RTL already handled is marked so, and its fix is the specification's wording.

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R24
     - A hit waits for its S2 result while its FTQ index is one or two after the last S2 report.
       When S2 has reported a block 46 entries ahead (a long refill before a loop head while the
       FTQ fills), the hit matches modulo 48 and waits for a report that has gone by: a hang.
     - high
     - A hit waits only when it is the block allocated in the previous cycle, which S2 reports
       in the next one.
     - micro-op queue unit test (wrap case); assertion that a held hit waits at most two cycles;
       ``uop_headmiss`` and its small row (a hit reaches the port within 32 cycles), and the
       ``_stall`` rows (no hang)
   * - R25
     - An S2 override of a partial hit leaves the first rest running in F0, so the micro-ops after
       a predicted-taken branch are delivered.
     - high
     - None needed: the override comes in the cycle after the hit leaves F1, while the rest still
       waits in its register, and cancels or replaces it there. The specification now says so.
     - assertions that a rest is cancelled only while it waits and that one rest is in flight;
       micro-op cache unit test; ``uop_partial`` and its small row (stream and offset order)
   * - R26
     - The "new end" of an override of the last hit is undefined, and S2's raw end can drop
       micro-ops that the check against S2 puts back, so a jump is never delivered.
     - high
     - None needed: the drop, the rest and the pending clear all use the end of the check against
       S2. The specification now names it the S2-checked end.
     - micro-op cache unit test (S2 lengthening, S2 without a branch slot)
   * - R27
     - Two valid lines of one set hold the same block (two passes looked up before the first
       fill lands). A way mux that ORs the matches would mix them.
     - high
     - The lookup picks the lowest matching way, so no mix. Duplicates wasted capacity and could
       hide a longer copy, so a lookup that matches several first lines now invalidates every
       copy but the one it uses.
     - micro-op cache unit test (duplicate fill); assertion ``a_one_copy``; ``uop_twolen`` and
       its small row
   * - R28
     - An override that keeps the block restores the pending half from before it, so the next
       packet decodes the second half of an edge instruction as a start.
     - high
     - None needed: a keep override never restores. The specification now says so with the case.
     - ``uop_edge``, ``uop_edgepath`` and their small rows, which do not force the aliasing BTB
       slot of the case
   * - R29
     - In build mode a loop made of taken targets is looked up every cycle and the fill buffer
       never gets the port, so the loop is never installed.
     - medium
     - None needed: a block waiting in F1 behind a busy F2 hands one re-read to a waiting fill.
     - ``uop_selfloop`` and its small row (at least 90 % of blocks hit after warm-up)
   * - R30
     - An aged update holds S0 in the cycle after a back-end redirect, so the target reaches F0 a
       cycle late and the micro-op cache penalty is 5 (limit 4).
     - medium
     - S0 never holds in the cycle after a redirect, nor in the second cycle after a back-end
       redirect, where the block after the target reads. An aged update on a bank that these
       reads use waits one or two more cycles, which the redirect cycle, with no prediction read,
       makes possible.
     - ``uop_extend`` and its small row (bound 4, worst 4); update-queue and BPU unit tests;
       proof ``a_updq_wait_bound``
   * - R31
     - Stale resends of a bimodal update whose bucket changed go through aged holds in a
       one-packet loop, and can cost delivery.
     - medium
     - None yet; listed in the known issues.
     - bimodal drops reported in every run; ``loop_matmul`` delivery
   * - R32
     - Several wording gaps: S2 and the hit's check redirect meeting on one block, the register in
       front of F0 missing from the redirect rules, the target of a back-end redirect after an
       override refetch, the install rule after a hit or a rest, what "wrong" means in the bimodal
       update, and when the stale check reads the queued count.
     - note
     - The micro-op cache and redirect sections were reworded. The two bimodal points are not
       yet.
     - none
   * - R33
     - An update issued during the reset sweep could write back a row before the sweep clears it.
     - note
     - None needed: each queue drops the updates that arrive while its array's sweep runs and
       issues nothing else then.
     - update-queue unit test (every push during the sweep dropped); proof ``a_updq_sweep``
   * - R34
     - A back-end redirect to a 32-bit instruction whose first half is the last halfword of a packet
       targets a block with no micro-op, which is never installed, so the instruction comes with
       the next block after 7 cycles (8 in the large build, limit 4).
     - medium
     - Such a block is installed as a stub line that carries the instruction, taken from the next
       block's first row and invalidated with either cache line it draws from. After a stub hit
       the next block starts one halfword later. An edge CFI is left out and stays in the known
       issues.
     - ``uop_stub`` and its small row (bound 4, ``stub_hit``); micro-op cache unit test

Review of the allocation change
-------------------------------

The direction predictor now allocates in every free table above the provider, and the change gave
table 0 a history of 4 bits. The large build's table 0 has since gone back to 8 bits, the shortest
that its requirement allows, and the small build's keeps 4. Before the RTL was changed, a reviewer who had no part in the change worked cases
through the changed specification and the reference model: the fold update and the checkpoint of
the shorter history, the restore on every redirect kind, and the update path (both slots of one
block allocating in one row, the useful check at the read, a full queue in one table, the periodic
useful clear and the no-change filter). The history unit tests and two top-level rows were run with
table 0 at 4 bits, and with it at 3 bits as a control. The cases that held are not listed.

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A2
     - The history unit reads a window of four leaving bits below the pointer, and one cycle can
       add four bits. With a history of 3 bits one leaving bit is written in the same cycle, and
       the history test fails. Nothing stated that 4 is the shortest length the RTL supports.
     - note
     - The history unit refuses at elaboration a table history shorter than four bits.
     - ``hist_large``, ``hist_small``; ``make lint`` and ``make elab``
   * - A6
     - Both slots of one block allocate in one row of one table, so the row's single write changes
       both slots, while the text said that the write keeps the other slot as read. The model's
       self-test had no such case.
     - note
     - The text says that a slot the update does not change is kept as read.
     - ``ref_model``; TAGE unit tests
   * - A13
     - The TAGE unit stopped at the first free table and asserted one allocation per slot, so the
       assertion would fire on the first allocation in two tables.
     - medium
     - The allocation takes the mask of free tables above the provider, and the assertion checks
       that a slot allocates only in free tables above its provider.
     - ``tage_large``, ``tage_small``; the ``sort`` rows
   * - A14
     - With TAGE disabled at prediction, a mispredicted update clears useful bits. The model
       cleared row 0 of every table, the RTL the block's own hashed row, and the text named no
       row. This predates the change and matters only if the TAGE enable changes during a run.
     - note
     - The specification names the block's own row, computed from its checkpoint, and the model
       clears that row as the RTL does.
     - ``tage_toggle`` (TAGE switched on in mid-run), ``tage_toggle_small`` (switched off);
       ``tage_off`` rows

Review of the loop predictor, the statistical corrector, the FTQ metadata and the model timing
----------------------------------------------------------------------------------------------

Before these were written, one reviewer who had no part in them worked cases through the plan of
the statistical corrector and the loop predictor, the FTQ metadata in fewer macros and the scoring
of accuracy at the design's update timing.

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - With two blocks per metadata row, a redirect names the first block of a row, the target
       takes the second index, and at its S2 the pair is written with a squashed block still held
       in the one-entry buffer. A later replay of the first block restores another block's
       checkpoint. A pre-decode redirect of a block still in the buffer reads the previous lap's
       row.
     - high
     - Two banks by index bit 0, not pairs (specification, FTQ). The commit read goes ahead of
       S2, and an S2 write that loses its bank is parked for one cycle. A redirect takes its
       checkpoint from S2's registers, else the parked write, else the SRAM, and a parked write of
       a squashed block is dropped.
     - ``ftq_renamed``, ``ftq_renamed_small`` (mispredict, then replay, of one even block, and a
       replay of it again); ``ftq_pd_partner``, ``ftq_pd_partner_small`` (pre-decode redirect of a
       block whose partner has not passed S2); FTQ unit tests (restores from the parked write);
       history and return-stack checkers on every row
   * - L2
     - A 700-pass loop whose body branch mispredicts every few passes: each redirect takes the
       loop entry out of sync, and the next advance comes before the last one commits, so the entry
       never resyncs and every exit is lost.
     - high
     - Resync at a marker, forwarded into an advance of the same cycle. Each block checkpoints its
       bound entry or the active one, and a restore puts that entry back in or out of sync.
     - ``looplong``, ``looplong_small``, ``loop_reset`` (``+loop_exit_min_pct``); loop unit tests
       (marker resync meeting a lookup and an advance in one cycle)
   * - L3
     - An earlier taken branch in the packet changes where the loop's block starts, so a loop
       tagged by block and slot trains two entries and neither becomes confident.
     - medium
     - Entries are tagged by the branch's own packet and offset, and bound to a BTB slot by
       offset.
     - ``loopskip``, ``loopskip_small`` (``+loop_right_min_pct``)
   * - L4
     - The small build's margin is under 15 % with 1.6 Kbit more, and the cap left out the
       corrector's queues and the metadata registers.
     - high
     - A cap of 3.0 Kbit large and 2.0 Kbit small on every flop the two bring, measured against
       the build before them.
     - ``make synth`` flop count per unit, both builds
   * - L5
     - The model cannot see the design's sync state, and applying updates at commit biases the
       comparison against a correct design.
     - medium
     - The model has no sync state and predicts with the committed stream's count. Updates take
       effect at commit plus the specification's fixed latency of 6 cycles, with the allocation
       cycle from a monitor as a timing input.
     - every row with ``+mpki_check``; the ``MEASURE loop and corrector`` line with LOOP_LOST

Review of the loop predictor's S2 binding, its two-entry restore and the model's block rules
--------------------------------------------------------------------------------------------

Before the change, one reviewer who had no part in it worked cases through the changed loop section
and the model's scoring rules (L6 to L10). The last three rows are the findings of the review of
the previous round's results, which led to the change.

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 30 26

   * - id
     - failing case
     - severity
     - fix in the plan
     - covered by
   * - L6
     - The checkpoint saved count and in-sync bit but not exit-seen or the marker. An out-of-sync
       entry predicts an early exit in block B (count 0, exit-seen set); a redirect names B and
       puts the count back with exit-seen still set, so the marker's resync takes the count alone,
       20 low. Or an entry saved out of sync whose marker has since committed gets back a squashed
       marker and counts four iterations twice.
     - high
     - The checkpoint holds count, in-sync and exit-seen. An entry saved in sync gets its count
       back and B as its last advancing block. One saved out of sync takes the rule of an entry
       outside the checkpoint (marker B, count 0). Every count restart clears exit-seen.
     - loop unit cases ``test_early_exit_restore`` and ``test_committed_marker_restore``
       (``loop_large``, ``loop_small``)
   * - L7
     - A block that ends an inner loop at slot 0 and continues the outer loop at slot 1 uses two
       loop entries, but the metadata kept one hit, so the other entry was neither advanced nor
       checkpointed nor given its corrected outcome.
     - medium
     - A hit and entry number per conditional slot, both advanced, and the block's own entries
       among the checkpoint's first candidates.
     - loop unit case ``test_inner_exit_outer_continue``; ``loopnest``, ``loopnest_small`` (two
       back edges in one packet)
   * - L8
     - A replay restarts fetch mid-block, the new block misses the BTB and the loop branch has no
       slot or hit, so the mispredict's corrected outcome reaches no entry, which is then one
       iteration short and mispredicts the exit.
     - medium
     - B's corrected outcome reaches the entry of the branch at the redirect's offset, matched by
       address in the table, whether or not B recorded a hit.
     - loop unit case ``test_no_hit_redirect``
   * - L9
     - Model blocks and design blocks differ after the model's own mispredict, so a model block
       may have no allocation or commit cycle of its own, and two writers of the model would time
       it differently.
     - medium
     - A model block takes the allocation cycle of the design entry that holds its first
       instruction, and its updates become visible the fixed latency after the commit of the entry
       that holds its last instruction.
     - every row with ``+mpki_check``; ``ref_model`` (timed block ends); the model's timing rule
       in the specification
   * - L10
     - The testbench injects replays, traps and interrupts that start design blocks mid-packet, which
       miss the BTB and TAGE indexed by block start. A model that forms blocks only from its own
       predictions never restarts there, which is unfair to the design by about 0.5 MPKI at one
       replay per 1,000 instructions.
     - medium
     - The model also starts a block at every replay, trap and interrupt return that the testbench
       injects.
     - MPKI rows; a probe with ``+replay_rate=2 +trap_rate=1`` on ``sort``, ``sort_small``,
       ``recurse`` and ``treewalk_small`` (known issues)
   * - L11
     - The large build's layout missed setup by 15.4 ps on a path from a BTB bank's row select,
       through the tag compare and hit, into the loop predictor's binding, all in S1.
     - high
     - S1 forms use, direction and entry per halfword from the PC alone, and S2 selects them by its
       registered slot offsets. No BTB SRAM output reaches a loop flop in the cycle it is read.
     - ``make synth`` (static timing from the BTB macros to the loop flops) and ``make pnr`` of the
       large build
   * - L12
     - On ``databranch`` a redirect from a body branch squashed the last advancing block of the
       period-four branch's entry and took it out of sync until its marker committed (110
       mispredicts of that branch against the model's 11, ``LOOP_LOST`` 882).
     - high
     - The checkpoint of two recently advanced entries, restored at every redirect.
     - loop unit case ``test_body_mispredicts``; ``databranch``, ``databranch_small``,
       ``loopcount``, ``loopskip`` with raised ``+loop_exit_min_pct`` and ``+loop_right_min_pct``
   * - L13
     - The model formed its blocks from the committed stream, never started one at a redirect
       target, and trained its tables during the reset sweep, when the specification drops every
       update, so it departed from the specification in the design's disfavour.
     - high
     - The model forms blocks from its own predictions and the committed stream, starts one at
       every injected event, drops the updates of the sweep and predicts fall-through meanwhile;
       the gshare gets the same rules.
     - every row with ``+mpki_check``; ``ref_model`` (sweep and block-end checks)

Faults found during closure
---------------------------

The rows below are faults that the tests and the limit checks of this round found in the RTL,
each with the test that failed before the fix.

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 30 26

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R35
     - A back-end redirect to the last halfword of a packet with a pending first half. The next
       block missed the micro-op cache but waited in F1 for the F2 register to empty, was still in
       F1 when S2 overrode it, and was fetched again, so the first micro-op came after 10 cycles
       (limit 8 on an instruction-cache hit).
     - high
     - A block that misses the micro-op cache leaves F1 without waiting. Only a hit waits.
     - ``dispatch``, ``ind_on``, ``ind_off`` and their small rows (worst 10 before, 7 after); the
       penalty check of every row
   * - R36
     - With the FTQ full, every S0 stall put the S2 metadata write three entries behind the commit
       read, and with two metadata banks chosen by index bit 1 the write took the read's bank every
       other cycle. Committed blocks waited for their update, the FTQ stayed full and fetch ran dry
       (``loop_matmul_small`` 86.7 %).
     - high
     - Four metadata banks chosen by the two low index bits, which doubled the metadata macros.
       Now two banks, in which the commit read goes ahead of S2 and a losing S2 write is parked
       for a cycle (specification, FTQ).
     - the ten delivery rows with ``+delivery_min_pct=90``; ``ftq_large``, ``ftq_small``
   * - R37
     - A bimodal update meets a full queue and is dropped, so an alternating branch sees two equal
       outcomes in a row and its P bit flips for good. Every history context of the branch then
       allocates TAGE entries that defer to the wrong base (three times in one ``threebr`` run).
     - medium
     - Two holding registers in front of the bimodal queue. An update is dropped only when the
       queue and both registers are full.
     - ``bim_large``, ``bim_small`` (a full queue and registers give exactly one drop); the
       ``threebr`` rows (bimodal drops 20 before, 0 after)
   * - R38
     - Several instances of one branch and history mispredict while in flight together, and each
       later allocation rewrites the entry that the first one made, resetting its counter.
     - medium
     - An allocation that finds its own tag in the slot trains that entry instead.
     - ``tage_large``, ``tage_small``; the ``recurse`` rows
   * - R39
     - The TAGE drop signal followed the prediction hash through the queue's pick and collapse out
       of the module, and ``sq_tage`` synthesized alone missed 2,100 ps by 49 ps.
     - low
     - The drop leaves from a flop and UPDATE_DROP counts it one cycle later, once per update.
     - TAGE and BPU unit tests; synthesis of ``sq_tage`` alone
   * - R40
     - The prediction's bank, hashed from the late restored history, gated the update queue's
       pick, removal and collapse in the same cycle, which was the latest path of ``sq_tage``.
     - low
     - Each bank's oldest ready update is picked from flops. Entries stay in their slots, ordered
       by an age matrix, so the prediction's bank only gates one pick bit per slot and there is
       one next state. ``sq_tage`` alone went from 11,562 to 10,372 µm² and from 153 to 334 ps of
       estimated slack.
     - update-queue unit and model tests; proofs and benches (``make formal``), with the wait
       bound proved at three entries; synthesis of ``sq_tage`` alone by the command and
       constraints of ``make synth`` with ``sq_tage`` as top
   * - R41
     - In the first layouts the port delays counted from the ideal clock, while every register
       behind the ports sat on the clock tree, so every input register missed hold by the tree's
       insertion delay (-520 ps on 12,238 endpoints).
     - high
     - The layout constraints count port delays from a virtual clock that carries the insertion
       delay (500 ps), with the reason in the constraint file.
     - ``make pnr`` (hold slack per corner in the report check)
   * - R42
     - A virtual port clock with the WC insertion delay also timed the BC corner, so the output
       ports missed hold at BC by 20.9 ps on a figure that no real clock gives.
     - medium
     - Port delays count from the clock at one of our registers at each corner, so each corner
       sees its own insertion delay (layout constraint file). The large build's layout then met
       hold at both corners, and its setup miss grew (known issues).
     - ``make pnr``, large build
   * - R43
     - The micro-op queue's age-compare assertion read the redirect and the FTQ head inside a
       function, where a concurrent assertion samples only the arguments, so the team simulator
       saw them after the clock edge and failed on a correct compare.
     - low
     - The redirect, the head and its side are passed as arguments. The restructured redirect
       path into the head row is taken.
     - ``uopq_edge_large``, ``uopq_edge_small`` (redirect and head from flops, every head position),
       under both simulators
   * - R44
     - A false BTB hit on a jump that the code no longer holds ended the block there, and the
       conditional branch behind it lost its predicted direction, so a rewritten loop mispredicted
       its back edge in every pass predicted before the commit rewrote the entry (``uop_falsehit``,
       212 mispredicts against the model's 52).
     - medium
     - A conditional slot behind a taken end keeps its direction, and pre-decode ends the block
       there on a false hit.
     - ``uop_falsehit``; micro-op cache unit test (directed false-hit case)
   * - R45
     - The BTB write of a missed block evicted a valid way while two ways of the set were empty.
     - low
     - The write takes the way that holds the tag, else the lowest empty way, else the hit way or
       the pseudo-random victim.
     - ``btb_large``, ``btb_small``; ``uop_falsehit``
   * - R46
     - A refill beat blocked the read of the block after a back-end redirect target in the second
       cycle, and a straddling target's first micro-op comes with that block (``sort_small``,
       10 cycles against 8).
     - medium
     - Refill beats are held for two cycles after a back-end redirect.
     - ``sort_small``; ``a_redirect_next_read_free`` in the instruction cache
   * - R47
     - A loop entry resynced at its marker kept the retired marker, so a later redirect of a
       younger block left it in sync with squashed passes counted, and it predicted the exit early
       (``loopskip``, 40 wrong loop predictions against the model's 9).
     - high
     - A resynced entry takes the youngest block in the FTQ as its live mark, and a ``since``
       count rebases an out-of-sync checkpoint of an entry that resynced after it.
     - ``loopskip``, ``loopskip_small``, ``loop_reset_small``; ``a_resync_mark_live``
   * - R48
     - A loop entry on slot 1 that gave way to slot 0's entry did not advance, and its count
       missed every such pass while it stayed in sync (``recurse``).
     - medium
     - Every bound entry advances.
     - ``recurse``, ``recurse_small``
   * - R49
     - A confident loop entry replaced a TAGE direction that was right (``bytecode`` from 0.245 to
       1.685 MPKI, ``recurse`` over the gshare limit).
     - high
     - A usefulness counter gates loop predictions, and age and confidence train on every loop
       prediction that was there.
     - ``bytecode``, ``recurse``, ``recurse_small``; the reference model's unit checks
   * - R50
     - Only slot 0's bound entry was checkpointed, so in a loop whose random body branch holds an
       entry of its own, every body mispredict took the back edge's entry out of sync
       (``looplong``).
     - high
     - The checkpoint takes a confident bound entry first, then the active entry, then any bound
       entry.
     - ``looplong``, ``looplong_small``, ``loop_reset``
   * - R51
     - The large build's layout missed setup by 180.2 ps on a path from the FTQ's retire pointer
       through the loop predictor's commit training (an exit that frees an entry) into its list of
       recently advanced entries, which dropped an entry freed in the same cycle.
     - high
     - The entries that a cycle frees or allocates are registered and mask the list one cycle
       later, and the pick reads the entries as they are at the start of the cycle (specification,
       loop predictor).
     - ``make pnr`` of the large build, whose violating paths no longer include it;
       ``loop_large``, ``loop_small``
   * - R52
     - An out-of-sync entry that a block older than its marker left alone was still counted as
       advanced and entered the recent list, so a later checkpoint could take it in place of an
       entry that had advanced.
     - medium
     - Only the entries that the block steps enter the list.
     - random case of ``loop_large`` and ``loop_small``
   * - R53
     - The loop predictor's ``a_checkpoint_distinct`` and ``a_slots_distinct`` fired in cycles with
       no advancing S2 block, whose slots the unit testbench drives at random.
     - low
     - Both hold only for an advancing S2 block.
     - random case of ``loop_large`` and ``loop_small``
   * - R54
     - In ``threebr`` the confident entry of a trip-one branch fell out of sync at 20 restores
       while TAGE trained. Each restored block had saved the entry out of sync and the entry had
       resynced since, so the restore took it out of sync again with the restored block as its
       marker, and TAGE mispredicted the branch meanwhile (74 mispredicts against the model's 64).
     - medium
     - A ``clean`` bit per entry. A restore puts back an entry saved out of sync that has resynced
       since and trained nothing after its resync, from its committed count and the saved count.
     - ``threebr``, ``threebr_small`` (model limit met); the loop unit cases for a clean and a
       trained resynced entry, and the random case's count of the rule
