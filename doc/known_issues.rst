Known issues
============

Each line names a missed target, a failing test or a weakness that a review or a probe found, with
its reason. None of them fails ``make test``. A top-level row
that misses a limit for a reason given here names that limit in its ``+known_miss`` knob in
``dv/tests/list`` and is reported as KNOWN, while its other checks still fail it. No feature of the
first release is missing, and no data corruption or hang is known.

Not yet built
-------------

- Two taken branches per cycle, the second later addition of the requirements, is not built. This
  RTL holds the parts of it that stand on their own: the commit port of up to two blocks per cycle,
  the second lane of the FTQ's PC read port, and the micro-op cache's split of every way into two
  banks. The micro-BTB's pair field, the two-lane S1 and S2, the bank function shared by every
  predictor array, two reads and two updates per array and cycle, the FTQ's second allocation and
  update lanes and the fetch of two blocks per cycle are not in this RTL.

Targets
-------

The figures are those of the README's tables, measured on this RTL by ``make test`` unless named.
Each of the targets below has had two rounds of work or more.

- Delivery of at least 90 % of the decode width is met on every delivery row in both builds (lowest
  ``loop_crc`` at 95.9 % and ``loop_full_small`` at 96.9 %) except ``uop_quiet`` in the large
  build, which delivers 89.6 % (97.7 % small). Its loop runs six blocks per pass, four packets of
  ten micro-ops and a closing pair of one and two (a taken ``beqz`` over an ``addi``, then ``addi``
  and ``bnez``), so at one block per cycle it delivers 43 micro-ops in six cycles. The delivery
  histogram has 1,667 cycles of 3 micro-ops, all of cause "block shorter than decode width", and
  8,333 of 8. The blocks average 7.17 micro-ops, under the 7.2 that the specification's delivery
  limit needs, so the loss comes from the program's closing blocks and not from a stall.
- Conditional MPKI at most 5 % above the reference model, both scored at the design's update
  timing with the loop predictor and the corrector on, is met on every row that checks it. The
  model forms its
  blocks from its own predictions, starts one at every injected replay, trap return and restart,
  and has the reset sweep (specification, "Targets and how they are measured"). With its earlier
  blocks, formed from the committed stream alone and without the sweep, ``recurse``, ``twosite``,
  ``bytecode``, ``bankloop`` and ``loop_one`` missed the limit too. The restore of the two most
  recently advanced loop entries brought ``databranch`` (0.988 and 1.032), its
  ``tage_toggle_small`` row (0.995) and every other loop row inside the limit, with ``LOOP_LOST``
  on ``databranch`` from 882 and 1,681 to 0. ``threebr`` had missed it since the loop predictor's
  S2 binding (74 mispredicts against 64 large, 63 against 54 small), because a restore took the
  confident entry of its trip-one branch out of sync again whenever the restored block had saved
  it out of sync and it had resynced since (design review R54). The restore of such entries brought
  it to 0.969 and 1.018, and it is at 1.015 and 0.983 on this RTL.

  - ``dispatch_nolpsc`` missed the limit on an earlier RTL, with 20 mispredicts against the
    model's 18, a limit of 18.9, and meets it on this RTL (0.028 against 0.028 MPKI). Both extra
    mispredicts are of the loop branch at 0x800000ce (taken, taken, not taken) in the fifth pass of
    the closing loop nest, while TAGE still learns it. The loop's two blocks both read bank 3 of
    TAGE table 0 in every cycle, so an update of that bank issues only once it has aged and holds
    S0. The entry that the first mispredicted exit allocated was written 11 cycles after its
    commit. Of the two blocks predicted before then, one lost its training and the other allocated
    the entry again one step lower, and at trace position 508,418 two taken trainings were still
    queued, so the design read -2 where the model read +1. Through that lower count the next exit
    set the entry's useful bit, and at 508,431 the entry no longer gave way to the taken bimodal.
    No TAGE update was dropped (12,412 pushes). These are the bank-conflict delays that the model
    leaves out and the 5 % bounds. With both predictors on, ``dispatch`` and ``dispatch_small``
    meet the limit (1.000 and 0.971 of the model on this RTL).

- The FTQ takes two commits per cycle but still reads metadata and sends updates for one block per
  cycle, so the second block of a double commit reaches the tables a cycle or more later than the
  model's fixed commit-to-table latency, a loss that the 5 % limit bounds. With the two-block
  commit port alone, before the micro-op cache's banks, ``threebr_nolpsc`` missed the model limit
  with double commits on half of the cycles (84 mispredicts against 79, a limit of 82.95) and met
  it with every commit single or every commit double. On this RTL it meets it (1.216 against
  1.216 MPKI). The FTQ's two updates per cycle come with the pair prediction.

- No row of the list injects replays or traps with an MPKI knob. A probe with replays and traps
  injected (``PLUSARGS="+replay_rate=2 +trap_rate=1"``) on ``sort``, ``sort_small``, ``recurse``
  and ``treewalk_small`` meets the model limit on all four (1.012, 1.023, 0.889 and 0.986), where
  the model without its starts at the injected events gives 1.051 on ``sort`` and 1.515 on
  ``recurse``. ``recurse`` then misses the gshare ratio (0.860): the design's MPKI rises from 1.80
  to 2.68 and the gshare's stays at 3.11, because a gshare indexes by branch address and history,
  not by block start.

- At most 0.7 times the gshare of equal storage, scored at the same timing, is met on ``sort``
  (0.680 and 0.685), ``recurse``, ``treewalk``, ``interp``, ``twosite``, ``bytecode`` and
  ``dispatch`` in both builds, and missed on ``threebr`` (1.031 and 0.966) and ``bankloop`` (1.474
  and 1.027). The reference model misses it there too (1.016 and 0.982 on ``threebr``, 1.474 and
  1.027 on ``bankloop``), and no direction predictor that keeps its state per branch can meet it.
  In ``bankloop`` 32 branches are each taken for the first time in their loop's second pass, so
  such a predictor mispredicts at least 32 times against a limit of about 31 (27 small). In the
  large build the design and the model both mispredict 65 times, because the passes predicted
  during the reset sweep mispredict as well. In ``threebr`` every remaining mispredict is a first
  visit to a history pattern, and a TAGE with unbounded tables of the same lengths over the same
  base, updated at once, still mispredicts 44 times against a limit of 40.6 in the small build
  (44.8 large). The alternatives studied in the reference model are listed in the specification's
  direction-predictor section.
- The small build's TAGE table 0 keeps 4 bits of history where the plan gives 8, because the
  small build's requirement caps only the longest history (128 bits). With 8 bits, ``sort_small``
  rose from 0.683 to 0.702 times the gshare (``make test`` on the RTL before this one), over the
  limit of 0.7. The large build's table 0 has 8 bits, the shortest that its requirement allows,
  which took ``sort`` from 0.662 to 0.674 times the gshare on the same RTL (0.680 on this one).
- In the large build's layout (``make pnr``) the clock tree reaches the SRAM macros up to 384 ps
  before the flops. Setup and hold are met with this skew, and no skew setting of the clock tree
  was tried.
- The small build's layout figures come from an RTL that differs from this one only in the micro-op
  queue's read pointer and occupancy, which there took the back-end redirect's compare last (setup
  +131.8 and +543.3 ps, hold +70.2 and +52.6 ps, routed netlist proved equal to that RTL). The
  small build has not been laid out on this RTL.
- The history and return-stack restore take S2's override flop, with the back-end redirect as a
  late cancel. The equivalence check of this form against the earlier one, which took the
  arbitrated redirect, ended undecided in both builds, because the two forms agree only under the
  FTQ's rule that its restore never meets a live S2 block. The assertion ``a_restore_s2_held``
  checks that rule in simulation only, and the return-stack proofs tie the cancel low, so they do
  not cover it.
- The plan's flop line for history buffer, folds, return stack and checkpoint copies is 1.5 Kbit
  in the small build; the design uses 1,537 bits plus 49 for S2's return-stack action. The build's
  total stays under its 24 Kbit limit.

- The loop predictor and the statistical corrector add 2,983 flops to the large build (loop
  predictor 2,241, corrector 378, the six counters of the register block 290, BPU and FTQ registers
  74) against the cap of 3,072 and the allowance of 2,949 + 256 = 3,205 that the checkpoint of two
  entries was given, and 1,804 to the small build (loop predictor 1,087, corrector 354, register
  block 290, BPU and FTQ 79, the rest 6 fewer) against 2,048 and 1,768 + 160 = 1,928. The loop and
  corrector figures are the unit split of ``make synth`` of this RTL, and the other terms the
  differences measured against the RTL of release 1.0. The S2 binding and the checkpoint of two
  entries took 34 flops off the large build's figure and left the small build's unchanged: the
  halfword results registered for S2 (144 and 64 bits) replace the loop metadata in S2's register
  and the ``since`` counts of the entries, and the FTQ's parked metadata grew by 30 bits. The mask
  of freed and allocated entries for the recent list and the ``clean`` bits add one flop per entry
  each (64 and 32). The corrector's four more flops are the age order of its two update queues. The
  corrector's update queues hold two entries, not four, to stay inside the cap.

Weaknesses
----------

- The micro-op cache's split into two banks per way doubles the small build's micro-op cache macro
  area, from 2,719.6 to 5,439.3 µm² by ``make synth``, because each bank has 16 rows and the
  shallowest macro of the catalogue has 32. The large build's grows by 4 %. The split is what the
  fetch of two blocks per cycle needs, so it stays in both builds.

- A loop entry whose branch the BTB did not give in a block's lookup is trained at commit but was
  not advanced. An in-sync entry with no advance in flight takes its committed count again, which
  repairs that, but an entry with advances in flight keeps the wrong count until then (14 of about
  3,800 loop predictions in one ``recurse`` run before the repair was added).
- The specification does not say what an entry that is allocated in the cycle in which its marker
  retires does. The loop unit testbench's model lets the allocation win, which clears ``clean``,
  and the random cases of both builds agree with the design, but no directed case is known to
  reach that cycle.
- ``make formal`` gives each proof ten minutes. On a machine kept at a load of about 25 by other
  jobs, the return stack's two proofs reached that limit undecided, which fails the run. On an idle
  eight-core machine the whole formal stage takes about six to eight minutes.
- A restore puts back every valid entry that an in-sync record names, also one that was freed and
  allocated to another branch since the block's lookup. The new entry then counts in sync from the
  old branch's count until its next exit or marker. It is not confident then, so by reasoning this
  costs no prediction, but no test probes it. A check would take a flop per entry.
- The checkpoint takes its two records from the block's own entries and the two most recently
  advanced ones, the confident candidates first. The plan puts the block's own entries first. With
  that order a data-dependent body branch's own entry took the place of the period-four branch's
  entry in ``databranch``, so the specification puts confidence first and says why.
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
  against the reference model, and meet that limit (24 mispredicts against the model's 27, and 10
  against 10, both scored at the design's timing). The loop is entered about 50 cycles after reset,
  while the sweep still clears the BTB and TAGE (256 cycles, 128 small). Until it ends the BPU
  predicts fall-through and the BTB drops its updates, so every pass is a back-end mispredict of
  about ten cycles, and the passes predicted before the first BTB write after the sweep mispredict
  too, in the design and the model alike. These are 22 of the design's 24 mispredicts (8 of the
  10), and the other two are the loop's exit and a branch of the start-up code. From the first BTB
  hit on, the loop runs at one block per cycle and the aged holds of S0 cost no mispredict. The
  repeating-mispredict case of review R15 would show a count near the loop's 4,000 passes and fail
  the row.
- A back-end redirect to a 32-bit branch or jump whose first half is the last halfword of a packet
  never gets a micro-op cache line, because a stub leaves out control-flow instructions, so it
  always takes the instruction-cache path. ``penalty_small`` reaches 7 cycles there and
  ``backpressure_small`` 7, within the limit of 8. The same holds for a ``lui`` or ``auipc`` there
  that fuses with the next instruction (``uop_stubpair`` rows).
- A stub that gets no line, because its edge instruction is a control transfer, a fused pair or an
  exception, also drops the next block's fill. In a loop whose taken branch goes to such an edge
  instruction, neither the stub's block nor the next one is ever installed, and both take the
  instruction-cache path on every pass. Refusing the stub in F2 from the opcode of its first half
  would let the next block be installed.
- Targets that needed a TLB request or a refill, or found the FTQ full, have no penalty limit and
  are reported separately (up to 65 cycles on ``uop_falsehit``).
- The enable rows (``ras_off``, ``ind_off``) require that at least 70 % of the returns or indirect
  jumps whose target changed mispredict, not every one, because the BTB learns a target only at
  commit and some returns still find the target they need.
- The update queue keeps every entry in its slot and orders the slots by an age matrix (design
  review R40), which took ``sq_tage`` synthesized alone at 2,500 ps from 11,562.4 to 10,371.9 µm².
  Its wait bound (``a_updq_wait_bound``) is proved with three entries, not four, because at four
  PDR did not decide it within the ten minutes that ``dv/formal/run.sh`` gives a proof. At three it
  takes under a minute, and the queue's other proofs run at four entries. At four the bound is
  checked only in simulation, by its concurrent form in the benches of ``make formal`` and by the
  looser latency check of the queue's unit tests. Since S0 also passes an aged update in the second
  cycle after a back-end redirect, the bound is W + 6D - 1 cycles for a read-modify-write queue and
  W + 2D - 1 for a plain write. The formal bench of the queue also passes with the looser bound of
  before, so only the proof at three entries pins it, and the queue's own unit bench
  (``updq_rmw``, ``updq_plain``) still drives prediction reads by the one-cycle rule and never
  reaches the second cycle.
- The synthesis estimate of the large build's netlist in ``make pnr`` gives +25 ps, with its worst
  path from S2's prediction into S2's mismatch flop, and the small build's +47 ps. The layouts meet
  setup by far more, so the estimate does not rank the layout's paths.
- Timing before layout comes from the synthesis estimate and from the static timing of the
  synthesized netlist with an ideal clock and ideal wires (``make synth``). That netlist has pins
  over the 320 ps slew limit, mostly on nets to SRAM macro pins and on the reset, and over the
  fan-out limit of 16 (14,092 slew, 1 capacitance and 4,207 fan-out violations in the large build,
  9,144, 36 and 1,968 in the small one). ``make synth`` prints these counts and does not fail on
  them. Layout repairs them, and its check fails on any that remain at either corner. None remain
  in either build.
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
- ``sq_bpu.sv`` still holds about 790 lines of code before its assertions, past the house limit
  of about 600, although S2's registers, its override and the redirect arbiter moved into
  ``sq_bpu_s2.sv``. The loop predictor's S2 wiring grew it by about as much. S1's final direction
  and target selection would be the next part to move out.
- The unit split of ``make synth`` keeps the units of its table as modules, so ``u_bpu`` includes
  its S2 unit and each predictor table includes its banked array and update queue.
