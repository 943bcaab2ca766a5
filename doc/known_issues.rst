Known issues
============

Each line names a missed target, a failing test or a weakness that a review or a probe found, with
its reason. None of them fails ``make test``. A top-level row
that misses a limit for a reason given here names that limit in its ``+known_miss`` knob in
``dv/tests/list`` and is reported as KNOWN, while its other checks still fail it. No feature of the
first release is missing, and no data corruption or hang is known.

Targets
-------

The figures are those of the README's tables, measured by ``make test`` unless named. Each of the
targets below has had two rounds of work, and the figures are the best measured.

- Delivery of at least 90 % of the decode width is met on every delivery row in both builds (lowest
  ``loop_crc`` at 96.5 % and ``loop_matmul_small`` at 96.8 %) except ``uop_quiet`` in the large
  build, which delivers 89.6 % (97.7 % small). Its loop runs six blocks per pass, four packets of
  ten micro-ops and a closing pair of one and two (a taken ``beqz`` over an ``addi``, then ``addi``
  and ``bnez``), so at one block per cycle it delivers 43 micro-ops in six cycles. The delivery
  histogram has 1,667 cycles of 3 micro-ops, all of cause "block shorter than decode width", and
  8,333 of 8. The blocks average 7.17 micro-ops, under the 7.2 that the specification's delivery
  limit needs, so the loss comes from the program's closing blocks and not from a stall.
- Conditional MPKI at most 5 % above the reference model, both scored at the design's update
  timing with the loop predictor and the corrector on, is met on ``sort``, ``interp``,
  ``treewalk``, ``deeprec``, ``bigloop``, ``dispatch``, ``uop_falsehit`` and the four loop and
  corrector programs (``loopcount``, ``looplong``, ``loopskip``, ``scbias``) in both builds, and
  on ``recurse_small``, ``bytecode_small`` (1.046) and ``bankloop_small``. It is missed on
  ``recurse`` (1.066 times the reference), ``databranch`` (1.169 and 1.285), ``twosite`` (1.364 and
  1.100), ``threebr`` (1.167 and 1.074), ``bytecode`` (1.150), ``bankloop`` (1.327) and
  ``loop_one`` (4.0 and 1.7, 24 and 10 mispredicts against 6). The rows that miss name the model
  limit in ``+known_miss``. Two rounds of work went into this limit. The second compared design and
  model branch by branch (``PLUSARGS=+mpki_by_pc=10`` on a row) and traced these mechanisms, none
  of which departs from the specification:

  - Reset sweep (``bankloop``, ``twosite``, ``loop_one``). The BTB and TAGE sweeps take 256 cycles
    in the large build (128 small), and the BPU predicts fall-through and fetch goes ahead
    meanwhile, so the programs' first passes are all back-end mispredicts and their updates are
    dropped by rule (39 in ``bankloop``, 27 in ``twosite``, 35 in ``loop_one``). In ``bankloop``
    every one of 15 branches gets its TAGE entry one taken pass later than in the model, which has no
    sweep. A scratch copy of the RTL whose S0 waits for the sweeps gave ``bankloop`` 49 against 49
    and ``twosite`` 12 against 12, but 69 against 55 on ``threebr`` and 146 to 464 more cycles from
    reset, and it would change the plan's rule that fetch goes ahead during the sweep, so it was not
    taken.
  - Blocks that a redirect starts in mid-packet (``databranch``, ``scbias``). The model forms its
    blocks from the committed stream and never starts one at a back-end redirect's fall-through. In
    ``databranch`` 289 of the 1,084 executions of ``value < 32`` (PC 0x800000e4) are in blocks
    that start at 0x800000e2 after a mispredict of the branch before it, and TAGE, indexed by the
    block's start, trains them apart: 129 of them mispredict (44.6 %) against 19.5 % in blocks that
    start at 0x800000e0, 284 against the model's 172 with both new predictors off. In ``scbias`` five
    block starts share one packet's BTB set of four ways, one of them made by such a redirect, and
    the block of the edge ``bltu`` at 0x800000fe misses the BTB about 300 times in 5,000, so that
    branch mispredicts 639 times against 408 (the row still meets the limit at 1.032). A scratch
    copy that kept those blocks out of the BTB brought it to 446 against 430. Letting such a block
    write the BTB only into an empty way would need a change to the specification.
  - Loop entries out of sync (``databranch``). A body branch mispredicts every few passes, and each
    redirect takes the period-four branch ``(i & 3) == 1`` out of sync until its marker commits
    (``LOOP_LOST`` 882 and 1,681), so the design mispredicts it 110 times against the model's 11
    (200 against 10 small). The loop predictor alone removes 131 mispredicts in the design and 226
    in the model (225 and 390 small). The corrector removes 31 in the design and 27 in the model
    (11 and 14 small), so it is not the cause. Its update queues of two entries drop about 165
    updates on this row, and a trial with four entries, over the flop cap, took mispredicts only
    from 1,658 to 1,638.
  - Late writes. Bank conflicts hold about 27 % of bimodal writes, 13 % of TAGE writes and 4 % of
    BTB writes past the 6-cycle latency, as the specification allows. The model scored at 9 cycles
    moves ``databranch`` from 23.33 to 23.37 and ``threebr`` from 0.90 to 0.93, so these cost little.
  - ``threebr``, ``recurse`` and ``bytecode`` were not traced to one mechanism. On ``threebr`` the
    extra mispredicts of its worst branch (22 against 18) are spread over three block starts. On
    ``twosite``, ``bytecode`` and ``dispatch`` a few mispredicts decide the ratio.

  With the two predictors off, the ``_nolpsc`` rows miss by about as much (``recurse`` 1.056,
  ``databranch`` 1.070, ``twosite`` 1.364, ``threebr`` 1.305, ``bytecode`` 1.151, ``dispatch``
  1.111, ``bankloop`` 1.327).
- At most 0.7 times the gshare of equal storage, scored at the same timing, is met on ``sort``
  (0.665 and 0.680), ``recurse``, ``treewalk``, ``interp``, ``twosite``, ``bytecode`` and
  ``dispatch`` in both builds, and missed on ``threebr`` (1.086 and 1.000) and ``bankloop`` (1.625
  and 1.000). The reference model misses it there too (0.93 in both builds, and 1.23 and 1.00), and
  no direction predictor that keeps its state per branch can meet it. In ``bankloop`` 32 branches
  are each taken for the first time in their loop's second pass, so such a predictor mispredicts
  at least 32 times against a limit of 28. In ``threebr`` every remaining mispredict is a first
  visit to a history pattern, and a TAGE with unbounded tables of the same lengths over the same
  base, updated at once, still mispredicts 44 times against a limit of 40.6. The alternatives
  studied in the reference model are listed in the specification's direction-predictor section.
- Setup at the slow corner in the large build's layout (``make pnr``) was missed by 15.4 ps on the
  RTL before the loop predictor's binding moved to S2, after three layouts in this round (best
  figure; the small build passed with +260.0 ps). The worst path ran from the row select of a BTB
  SRAM bank, through the way's tag compare and the hit, into the loop predictor's binding and its
  active-entry index, so S1's SRAM read and the loop predictor's S1 work shared one cycle. The loop
  predictor now matches the packet by the S1 PC alone and binds in S2 from registered halfword
  results and S2's slot offsets. In ``make synth`` of this RTL the static timer finds no path from a
  BTB macro to a loop predictor flop, the worst path into the loop predictor starts at S2's
  prediction register (+262.7 ps), and the worst paths of both builds lie elsewhere. No layout has
  been made of this RTL, so the figure above stays open until one is. That layout had 0 unrouted nets, 0 router DRC
  markers, hold slack of +52.0 ps at WC and +45.4 ps at BC, and its routed netlist is proved equal to the
  RTL. The first layout of this
  round, on the RTL as the round began, missed by 67.2 ps from ``redirect_valid_i`` to the
  pre-decode redirect register, through the F2 register's adoption of S2's result. The F2 register
  now adopts S2's result by S2's own flops, the keep bits are built from S2's flops and the two
  redirects that outrank an override, the micro-op queue's head row loads without the kill and its
  occupancy comes from the cut lane, so that path and the micro-op cache fill record left the list.
  A second layout on an RTL between the two missed by 389.0 ps on the same loop path, whose
  placement left it at -1,865 ps before repair, and the repair then took fewer steps on every other
  path. The flow now has the repair go on closing every path within reach (``tools/pnr.mk``). The
  port delays count from the clock at the first valid flop of the micro-op queue's head row, which
  arrived within 2 ps of the median of our flops' arrivals at both corners in the first layout. The
  tree reaches the SRAM macros up to 350 ps before the flops, so an input path into an SRAM address
  loses that much against a path into a flop, which is the real skew between our neighbours' flops
  and our macros.
- ``.ci/run`` took 52 minutes in a clean clone of this RTL, on a machine that ran both layouts, a
  synthesis and the gate-level test at the same time, against the half hour that CI aims at. The
  proofs now run beside the tests. The mutants took 848 s of it. The rows run once, instrumented
  for coverage.
- The plan's flop line for history buffer, folds, return stack and checkpoint copies is 1.5 Kbit
  in the small build; the design uses 1,537 bits plus 49 for S2's return-stack action. The build's
  total stays under its 24 Kbit limit.

- The loop predictor and the statistical corrector add 2,915 flops to the large build (loop
  predictor 2,177, corrector 374, the six counters of the register block 290, BPU and FTQ
  registers 74) against a cap of 3,072, and 1,768 to the small build (loop predictor 1,055,
  corrector 350, register block 290, BPU and FTQ 79, the rest 6 fewer) against 2,048. These come
  from ``make synth`` of the RTL with the two added against the RTL of release 1.0, before this
  round's FTQ and false-hit changes, so the large build has 157 bits to spare. The S2 binding and
  the checkpoint of two entries took 34 flops off the large build's figure and left the small
  build's unchanged: the halfword results registered for S2 (144 and 64 bits) replace the loop
  metadata in S2's register and the ``since`` counts of the entries, and the FTQ's parked metadata
  grew by 30 bits. The corrector's update queues hold two entries, not four, to stay inside the
  cap.

Weaknesses
----------

- A loop entry whose branch the BTB did not give in a block's lookup is trained at commit but was
  not advanced. An in-sync entry with no advance in flight takes its committed count again, which
  repairs that, but an entry with advances in flight keeps the wrong count until then (14 of about
  3,800 loop predictions in one ``recurse`` run before the repair was added).
- The loop unit testbench still drives the loop predictor's port list from before the S2 binding
  and the checkpoint of two entries, so its rows do not build until its model follows the
  specification's loop section. Until then the loop predictor is tested by the BPU unit rows and
  the top-level loop rows alone. The resync saturates its count at 1023, which the specification
  now states. The interface document says that a disabled predictor reports no hit, and the loop
  section says that its enable stops predictions only.
- The update-queue instance and the per-bank port multiplexing of the prediction read, the issued
  update and the reset sweep are written out in each of the five predictor table units
  (``sq_bim``, ``sq_btb``, ``sq_tage_table``, ``sq_ind_table``, ``sq_sc_table``). One banked-array
  unit around the update queue and the SRAM wrapper would serve them all. It would touch every
  predictor array and the proved queue, and has not been done.
- The indirect predictor hashes only the conditional-branch history, so a dispatch loop whose
  history stays constant (``interp``) cannot be told apart: its indirect jumps mispredict at
  38 per 1,000 instructions in the design and in the reference model.
- A bimodal update of a branch whose bucket saw a counted update since its read is sent again
  even when it changes nothing. In a loop whose exit is counted, the inner blocks predicted before
  the exit's write lands are all resent, and in a one-packet loop they go through aged holds of S0.
  The holding registers in front of the bimodal queue took the drops down, and they are reported,
  not bounded.
- A pre-decode redirect is also raised when only the history bits or the return-stack action of a
  block are wrong. With every predictor off (``nopred``) every block with a conditional branch is
  redirected this way.
- The boot block is allocated in the second cycle after reset, because S0 takes the boot PC from a
  flop that loads it in the first cycle.
- The ``loop_one`` rows require an aged update to hold S0 and check their conditional mispredicts
  against the reference model, but they miss that limit (24 and 10 mispredicts against 6, both
  scored at the design's timing) and carry ``+known_miss=model``. The loss comes from the reset
  sweep, which the reference model does not have. The loop is entered about 50 cycles after reset,
  while the sweep still clears the BTB and TAGE (256 cycles, 128 small). Until it ends the BPU
  predicts fall-through and the BTB drops its updates, so every pass is a back-end mispredict of
  about ten cycles, and the passes predicted before the first BTB write after the sweep mispredict
  too. These are 22 of the 24 mispredicts (8 of the 10), and the other two are the loop's exit and
  a branch of the start-up code. From the first BTB hit on, the loop runs at one block per cycle
  and the aged holds of S0 cost no mispredict. The repeating-mispredict case of review R15 would
  therefore be reported as KNOWN with a count near the loop's 4,000 passes, not fail the run.
- A back-end redirect to a 32-bit branch or jump whose first half is the last halfword of a packet
  never gets a micro-op cache line, because a stub leaves out control-flow instructions, so it
  always takes the instruction-cache path. ``penalty_small`` reaches 7 cycles there and
  ``backpressure_small`` 7, within the limit of 8.
- Targets that needed a TLB request or a refill, or found the FTQ full, have no penalty limit and
  are reported separately (up to 65 cycles on ``uop_falsehit``).
- The enable rows (``ras_off``, ``ind_off``) require that at least 70 % of the returns or indirect
  jumps whose target changed mispredict, not every one, because the BTB learns a target only at
  commit and some returns still find the target they need.
- The update queue builds its next state once for every bank that prediction may read and once
  for no read, and the prediction's bank picks one at the end (design review R40). This costs
  area. Synthesized alone at 2,500 ps, ``sq_tage`` takes 11,571 µm² in 27,103 cells and meets the
  synthesis estimate with 170 ps to spare. A queue whose entries stay in their slots, ordered by
  an age matrix, brought it to 10,359 µm² in 16,637 cells with 250 ps to spare, and passed the
  queue's unit and model tests. Its proof of the wait bound (``a_updq_wait_bound``) closed only
  with the queue's own assertions proved alongside and the bound split per marked update, after
  24 minutes of PDR on a loaded machine. That is over the ten minutes that ``run.sh`` gives a
  proof, against under three minutes for the queue as it is, so that queue was not taken.
- The synthesis estimate of setup slack is +5 ps in the large build and +36 ps in the small one
  (``make synth``), against +162.6 and +94.9 ps in the static timing of the same netlists. The
  estimate's worst path in both builds is the BTB-to-loop-predictor path that misses in the large
  build's layout.
- Timing before layout comes from the synthesis estimate and from the static timing of the
  synthesized netlist with an ideal clock and ideal wires (``make synth``). That netlist has pins
  over the 320 ps slew limit on nets to SRAM macro pins and on the reset, which layout repairs.
- The gate-level test (``make gate``) runs the synthesized netlist, not the routed one, without
  timing, on one row per build. It leaves out the checkers bound into the design's units (history,
  return stack, quiet predictor, micro-op cache inclusion, update-queue counts and corner-case
  counters), so a row with ``+cover=``, ``+uopc_penalty_max``, ``+uopc_hit_wait_max`` or
  ``+bim_drop_check`` cannot run on a netlist, and the redirect penalty is not split by class
  there. The design's MPKI figures are measured at the ports and printed with the instant-update
  figures, but a netlist shows no FTQ allocation to time the models, so the gate rule drops the
  MPKI knob and a netlist run has no timed figures.
- The testbench sees squashes inside the design only through the order of FTQ indices on the
  micro-op port; that every FTQ entry is committed or squashed exactly once is checked by the
  FTQ's own scoreboard assertion, and by a proof bounded at 13 cycles (``make formal``).
- Line coverage comes from Verilator, which places no point on a continuous assignment or in a
  package function and counts cycles under reset, so the figures of ``make coverage`` overstate
  what the tests exercise. Arms whose only statement is ``return`` are excluded because Verilator
  never counts them.
- ``verilator -Wall`` is not clean on the testbench sources (unused class members, blocking
  assignments in models, width expansion). Lint runs clean on the shipped RTL of both builds.
