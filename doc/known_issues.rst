Known issues
============

Each line names a missing feature, a missed target, a failing test or a weakness that a review or
a probe found, with its reason. None of them fails ``make test``.

Features not built yet
----------------------

- TAGE with folded-history checkpoints, the return stack, the micro-op cache, the indirect
  predictor and next-line prefetch. Their rules are in the specification. Until they exist,
  conditional directions come from the bimodal predictor, and returns and indirect jumps take the
  target that the BTB last saw. CTRL bits 3 to 7 are reserved.
- ``sq_fetch`` has no port yet that tells the micro-op cache which I-cache way a refill replaced,
  and pre-decode has no port through which a micro-op cache hit sets the pending half. Both come
  with the micro-op cache.

Targets
-------

- Conditional MPKI is within 5 % of the reference model on ``sort`` and ``databranch`` but not on
  ``recurse`` (48.5 against 43.6 in the large build, ``make test``). The reference model updates at
  once, while the design updates at commit and drops updates at full queues. The gap on
  ``recurse`` has not been analysed further.
- Conditional MPKI is not at most 0.7 times gshare's. With the bimodal predictor alone this cannot
  be met (``recurse`` 48.5 against gshare's 2.8); TAGE is the planned fix.
- Delivery from the micro-op cache and the 4-cycle micro-op cache redirect penalty cannot be
  measured until that cache exists. From the instruction cache, ``loop_rvc`` reaches 98.4 % of the
  decode width and ``loop_full`` 48.5 % (``make test``).
- ``make pnr``, the equivalence check of routed netlists and the gate-level test from X have not
  been run. The timing figure is the synthesis tool's estimate (``make synth``).
- Line and branch coverage and the formal proofs are not yet part of CI. The mutant table holds 22
  of its 30 rows; the other 8 are for the units not built yet.

Weaknesses
----------

- The first block after reset is taken by F0, the F2 register and the micro-op queue one cycle
  after reset ends, because their ready comes from a flop that reset clears. The FTQ holds the boot
  block meanwhile.
- The S0 PC loads ``boot_pc_i`` at clock edges while reset is asserted, so the clock must run for
  at least one cycle of reset.
- The testbench sees squashes inside the design only through the order of FTQ indices on the
  micro-op port; that every FTQ entry is committed or squashed exactly once is checked by the
  FTQ's own scoreboard assertion.
- ``verilator -Wall`` is not clean on the testbench sources (unused class members, blocking
  assignments in models, width expansion). Lint runs clean on the shipped RTL of both builds.
