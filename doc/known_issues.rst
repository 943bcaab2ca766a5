Known issues
============

Each line names a missing feature, a missed target, a failing test or a weakness that a review or
a probe found, with its reason. None of them fails ``make test``.

Features not built yet
----------------------

- An S2 override of a block served by the micro-op cache whose final end lies past the end it was
  served with fetches the whole block again, instead of only what remains after the served part.
- The micro-op cache's check of a hit repeats the pre-decode checks and the history check from the
  stored summary, but not the return-stack action check at the taken end. A stale call or return
  kind on a block served from the micro-op cache is repaired only by the back end.
- Line and branch coverage and the formal proofs are not part of CI yet.
- ``make pnr``, the equivalence check of routed netlists and the gate-level test from X have not
  been run. The timing figure is the synthesis tool's estimate (``make synth``).

Targets
-------

The figures are those of the README's tables, measured by ``make test`` unless named.

- Redirect penalty on a micro-op cache hit: median 4, but up to 9 cycles on the ``penalty`` rows
  (limit 4). A hit delivers only up to the end that S0 predicted. When S2 then predicts a longer
  end, the block is fetched again (7 cycles), and when the stored line itself ends at an earlier
  taken branch the refetch misses and takes the instruction-cache path (9 cycles). The fix (a held
  hit delivers the whole line and the queue cuts it at S2's end) touches the queue's trim rule on
  a path that was over the clock, and is not done.
- Redirect penalty on an instruction-cache hit: up to 9 cycles on the large ``penalty`` row
  (limit 8, median 4). One cause was seen: the refill beats of a next-line prefetch take the data
  macros in the cycle the redirect target is read, so the target is read again. Making prefetch
  beats wait while fetch reads would put a path from the fetch accept to ``axi_r_ready_o``, and it
  is not done.
- Delivery of at least 90 % of the decode width from the micro-op cache is met by ``loop_rvc``
  (100 %) and ``loop_saxpy_small`` (93.4 %) only. ``loop_full`` reaches 67.5 % and 67.9 %: its
  back end commits one block per cycle and the FTQ still loses cycles to metadata reads of
  committed blocks. ``loop_saxpy`` (81.4 %), ``loop_crc`` (58.2 %, 51.4 % small) and
  ``loop_matmul`` (75.3 %, 74.9 % small) have blocks of 8.5 to 9.4 micro-ops in the large build, so
  their loss is not the block size: the block after a hit enters F0 before build mode ends and
  takes the instruction-cache path once per pass, and ``loop_crc`` doubles its conditional
  mispredicts with the micro-op cache on, which has not been analysed.
- Conditional MPKI at most 5 % above the reference model is met on ``sort``, ``recurse``,
  ``databranch_small``, ``threebr_small``, ``bytecode_small``, ``treewalk``, ``deeprec``,
  ``bigloop`` and ``bankloop_small``, and missed on ``interp`` (1.20 and 1.40 times the
  reference), ``recurse_small`` (1.20), ``databranch`` (1.08), ``twosite`` (1.72 and 1.43),
  ``threebr`` (2.71), ``bytecode`` (1.46), ``treewalk_small`` (1.29), ``dispatch`` (1.10 and 1.15)
  and ``bankloop`` (16.9). On ``interp``, ``twosite``, ``bytecode`` and ``dispatch`` both figures
  are below 0.5 per 1,000 instructions, where a few dozen mispredicts decide the ratio. The
  reference model updates at once on the committed stream, while the design updates at commit
  through queues that drop updates when full (``treewalk`` drops 873 of 108,315 block updates). Two
  rounds were measured, with the predictors first integrated and again after aged updates were
  made to hold S0 and the FTQ metadata banks were changed (``sort`` 35.9 and then 35.6, ``recurse``
  2.18 and then 2.23, large). The figures above are the second round's.
- At most 0.7 times the gshare of equal storage is met on ``interp``, ``twosite``, ``bytecode``,
  ``treewalk`` and ``dispatch``, and missed on ``sort`` (0.72 and 0.74), ``recurse`` (0.75 and
  0.81), ``threebr`` (2.24 and 1.95) and ``bankloop`` (20.9 and 20.3). On ``threebr_small`` the
  reference model itself gets 13.2 against gshare's 0.97: two branches of one packet share a
  table-0 row and slot with different tags, and the specified allocation (the shortest table above
  the provider with a clear useful bit) keeps overwriting one with the other. ``bankloop``
  alternates every branch, which a short history predicts, and the design still mispredicts about
  one branch in eleven; the cause has not been found.
- ``.ci/run`` takes about 15 minutes on this machine (919 s), against the ten minutes that CI aims
  at. The top-level list runs in full under Verilator and only its tagged subset under the team
  simulator; the unit-test builds and the 30 mutant rows take most of the rest.
- The plan's flop line for history buffer, folds, return stack and checkpoint copies is 1.5 Kbit
  in the small build; the design uses 1,537 bits plus 49 for S2's return-stack action. The build's
  total stays under its 24 Kbit limit.

Weaknesses
----------

- Several iterations of a block that missed the BTB can commit before the first BTB write lands,
  and each picks a victim way, so one set can hold the block twice (predictor review R16).
- The indirect predictor hashes only the conditional-branch history, so a dispatch loop whose
  history stays constant (``interp``) cannot be told apart: its indirect jumps mispredict at
  38 per 1,000 instructions in the design and in the reference model.
- A pre-decode redirect is also raised when only the history bits or the return-stack action of a
  block are wrong. With every predictor off (``nopred``) every block with a conditional branch is
  redirected this way.
- No test bounds the pre-decode redirects that a micro-op cache hit raises when only its history
  bits differ, so a fault that adds such redirects (mutant M033, waived) changes only performance
  and goes unseen.
- The boot block is allocated in the second cycle after reset, because S0 takes the boot PC from a
  flop that loads it in the first cycle.
- The ``loop_one`` rows require an aged update to hold S0, but nothing bounds their mispredicts, so
  the repeating-mispredict case of review R15 would show only in the reported counts.
- With the return stack disabled, the counter ``ras_overflow_mispredict`` still counts, because
  the stack keeps being pushed and restored.
- The enable rows (``ras_off``, ``ind_off``) require that at least 70 % of the returns or indirect
  jumps whose target changed mispredict, not every one, because the BTB learns a target only at
  commit and some returns still find the target they need.
- TAGE's hash of the late history feeds the update queues' bank selection; a netlist timing of
  ``sq_tage`` alone showed -39 ps on that path where the synthesis estimate of the whole block is
  positive.
- The testbench sees squashes inside the design only through the order of FTQ indices on the
  micro-op port; that every FTQ entry is committed or squashed exactly once is checked by the
  FTQ's own scoreboard assertion.
- ``verilator -Wall`` is not clean on the testbench sources (unused class members, blocking
  assignments in models, width expansion). Lint runs clean on the shipped RTL of both builds.
