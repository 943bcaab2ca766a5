Known issues
============

Each line names a missing feature, a missed target, a failing test or a weakness that a review or
a probe found, with its reason. None of them fails ``make test``. A top-level row that fails for a
reason given here carries ``+known_issue`` in ``dv/tests/list`` and is reported as KNOWN.

Features not built yet
----------------------

- ``make pnr``, the equivalence check of routed netlists and the gate-level test from X have not
  been run. The timing figure is the synthesis tool's estimate (``make synth``).

Targets
-------

The figures are those of the README's tables, measured by ``make test`` unless named. Each of the
targets below has had two rounds of work, and the figures are the best measured.

- Redirect penalty on a micro-op cache hit: at most 4 cycles on ``penalty``, ``uop_extend`` and
  ``uop_stub`` in both builds, and at most 7 on ``penalty_small`` (limit 4). The remaining case is
  a target at a 32-bit branch whose first half is the last halfword of a packet (the loop branch at
  0x8000_008e of ``databranch`` in the small build). A block that holds only such a first half gets
  a stub line only when the instruction is not a CFI, because the predictors see an edge CFI at
  slot offset 0 of the next block, and delivering it with the stub's block would leave it outside
  every prediction. So that target still takes the instruction-cache path, and the branch comes
  with the next block once the pending half has settled in F2.
- Redirect penalty on an instruction-cache hit: met on the ``penalty`` rows (at most 6 and 7,
  limit 8). Other rows reach 10 (``dispatch``, ``ind_on``, ``ind_off``), which has not been
  analysed, and the rows with ITLB misses (``events``, ``sv39``) reach 17 and 18, because the
  testbench counts a target that missed the ITLB as an instruction-cache hit.
- Delivery of at least 90 % of the decode width from the micro-op cache is met by ``loop_rvc``,
  ``loop_full``, ``loop_saxpy`` and ``loop_crc`` in both builds and by ``loop_matmul`` in the
  large build (91.3 %), and missed by ``loop_matmul_small`` (86.3 %) although its blocks average
  4.3 micro-ops. The loss has not been analysed; the second design review shows how resent updates
  of a loop exit can take S0 holds (below). The rows measure with a back end that commits every
  cycle.
- Conditional MPKI at most 5 % above the reference model, measured with allocation in every free
  table above the provider and a 4-bit table 0 in both the design and the model, is met on
  ``sort``, ``treewalk``, ``deeprec`` and ``bigloop`` in both builds and on ``recurse_small``,
  ``dispatch_small`` and ``bankloop_small``. It is missed on ``recurse`` (1.16 times the
  reference), ``threebr`` (1.65, and 1.38 small), ``databranch`` (1.07 and 1.12), ``bytecode``
  (1.21 and 1.14), ``dispatch`` (1.16), ``bankloop`` (1.33), ``interp`` (1.20 in both builds) and
  ``twosite`` (2.00 and 1.43). On ``interp``, ``twosite``, ``dispatch`` and ``bankloop`` the design
  mispredicts 6, 14, 20 and 65 times against the model's 5, 7, 17 and 49, so a few mispredicts
  decide the ratio. The reference model predicts each block with every older update applied,
  while the design predicts about 48 blocks ahead of commit. A branch that mispredicts for want of
  an entry therefore mispredicts again in every instance predicted before the first update lands.
  On ``threebr`` the model's 48 remaining mispredicts are all such cold ones, and the design's
  79 are the same ones repeated. Two losses of the design were removed. A dropped bimodal update
  flipped the P bit of ``threebr``'s alternating branch at ``0x86`` three times in one run, each
  flip followed by a burst of TAGE allocations, and the bimodal queue now has two holding registers
  in front (bimodal drops on ``threebr`` 20 to 0, ``treewalk`` 1,639 to 355, ``sort`` 294 to 77,
  ``recurse`` 317 to 117). An allocation that meets the entry an earlier instance of the same
  branch and history allocated now trains it instead of writing it again.
- At most 0.7 times the gshare of equal storage is met on ``sort`` (0.688 and 0.698),
  ``recurse``, ``treewalk``, ``interp``, ``twosite``, ``bytecode`` and ``dispatch`` in both builds,
  and missed on ``threebr`` (1.36 and 1.14) and ``bankloop`` (1.67 and 1.08), where the reference
  model misses it too (0.83 in both builds, and 1.26 and 1.05). ``databranch``, ``deeprec`` and
  ``bigloop`` follow random data and carry no gshare ratio.
- ``.ci/run`` took 1,298 s (about 22 minutes) on this machine, within the half hour that CI aims
  at once coverage and formal are in, but above the ten minutes of the first landings. The rows run
  once, instrumented for coverage.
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
- A bimodal update of a branch whose bucket saw a counted update since its read is sent again
  even when it changes nothing. In a loop whose exit is counted, the inner blocks predicted before
  the exit's write lands are all resent, and in a one-packet loop they go through aged holds of S0.
  The holding registers in front of the bimodal queue took the drops down (``treewalk`` 355 of
  59,069 updates), and they are reported, not bounded.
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
- The prediction's TAGE index, hashed from the late restored history, still selects which banks
  the update queues may use, and the queue's pick, removal and collapse follow it in the same
  cycle. Synthesized alone at the slow corner, ``sq_tage`` meets 2,500 ps and 2,100 ps by the
  synthesis estimate, and this is its latest path at 2,500 ps. The drop that used to follow it out
  of the module, which missed 2,100 ps by 49 ps, now leaves from a flop. Removing the path needs
  the queue to take the prediction's bank only as a last gate.
- The testbench sees squashes inside the design only through the order of FTQ indices on the
  micro-op port; that every FTQ entry is committed or squashed exactly once is checked by the
  FTQ's own scoreboard assertion, and by a proof bounded at 13 cycles (``make formal``).
- Line coverage comes from Verilator, which places no point on a continuous assignment or in a
  package function and counts cycles under reset, so the figures of ``make coverage`` overstate
  what the tests exercise. Arms whose only statement is ``return`` are excluded because Verilator
  never counts them.
- ``verilator -Wall`` is not clean on the testbench sources (unused class members, blocking
  assignments in models, width expansion). Lint runs clean on the shipped RTL of both builds.
