Squall-IFU specification
========================

Squall-IFU is a decoupled instruction fetch unit for a 64-bit RISC-V core (RV64GC, Sv39 and Sv48).
A prediction pipeline (the BPU) runs ahead of fetch and writes one fetch block per cycle into the
fetch target queue (FTQ). The fetch pipeline takes blocks from the FTQ, translates them, reads the
instruction cache, pre-decodes, aligns and decodes them, and writes micro-ops into the micro-op
queue that drives the back-end port. Redirects from the back end, from pre-decode and from the slow
predictor come back to one arbiter in the BPU. Everything runs on one clock with one active-low
asynchronous reset, and every large array is a single-port SRAM macro behind ``sq_sram_sp``.

The ports, registers and the outcome of colliding requests are given in the interface document.
This document describes the inside of the block and the rules that the reference model follows.

Builds
------

``sq_pkg`` holds the configuration struct ``sq_cfg_t`` and its two values. Every unit takes the
struct as its ``Cfg`` parameter. The wrappers ``sq_ifu_large`` and ``sq_ifu_small`` fix the
configuration and the bus types.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - item
     - large
     - small
   * - fetch packet, decode width
     - 32 B, 8
     - 16 B, 4
   * - micro-BTB
     - 32 entries
     - 16 entries
   * - main BTB
     - 1024 sets x 4 ways
     - 256 sets x 4 ways
   * - bimodal (P and H arrays)
     - 512 rows x 16 counters
     - 512 rows x 8 counters
   * - ITLB
     - 32 entries
     - 16 entries
   * - instruction cache
     - 64 KiB, 4 ways, 64 B lines
     - 32 KiB, 4 ways, 64 B lines
   * - MSHRs, AXI data width
     - 4, 256 bits
     - 4, 128 bits
   * - FTQ
     - 48 blocks
     - 32 blocks
   * - micro-op queue
     - 40 micro-ops
     - 20 micro-ops
   * - predictor array banks, update queue depth, update wait limit
     - 4, 4, 8 cycles
     - 4, 4, 8 cycles
   * - TAGE tagged tables, history lengths
     - 6 tables of 1024 rows: 8, 19, 46, 111, 266, 640
     - 4 tables of 512 rows: 4, 20, 51, 128
   * - global history buffer
     - 1024 bits
     - 256 bits
   * - indirect predictor
     - 3 tables x 256, histories of tables 1, 3, 5
     - 3 tables x 128, histories of tables 1, 2, 3
   * - return stack
     - 32 entries
     - 16 entries
   * - micro-op cache
     - 2048 micro-ops, 64 sets x 4 ways of 8
     - 512 micro-ops, 32 sets x 4 ways of 4
   * - virtual, physical address
     - 48, 56 bits
     - 48, 56 bits

Fetch blocks
------------

A fetch packet is the aligned 32-byte window (16 bytes small) that holds a PC. We call its
halfwords 0 to H-1, where H is 16 or 8. A block runs from its start PC to the earliest of:

- the packet's last halfword,
- the last halfword of the first control-flow instruction (CFI) that is predicted taken,
- the last halfword of its second CFI, when a third CFI follows it in the packet (the cut).

The cut means that every branch has a slot in the BTB entry of some block. A block's end offset is
its last halfword, and its predicted next PC is the taken target, or the halfword after the end
offset. The next PC of a block that ends at H-1 without a taken CFI is the next packet base.

Predictors identify a CFI by the offset of its last halfword, which we call its slot offset. A
four-byte branch at halfword 3 has slot offset 4.

An edge instruction is a 32-bit instruction whose first half is halfword H-1 of one packet and whose
second half is halfword 0 of the next. It belongs to the block that holds its second half, at offset
-1, and predictors see it at slot offset 0. The pending first half is state of the boundary between
two blocks, held in F2. It is handed to the next block when that block starts at the following
packet base and the block before it ran to its packet end without a taken CFI. This also holds
across a pre-decode redirect that sends the next block to that address. In every other case the
pending half is dropped. The one exception to this ownership is a micro-op cache hit on a stub
line, which delivers the edge instruction with the block of its first half (see "Stub lines").

CFIs are classified from the instruction and the RISC-V link-register hints. A register is a link
register when it is x1 or x5.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - instruction
     - kind
   * - conditional branch, c.beqz, c.bnez
     - Branch
   * - jal, c.j with rd not a link register
     - Jump
   * - jal with a link rd
     - Call
   * - jalr with neither rd nor rs1 a link register
     - Ind
   * - jalr with rs1 a link register and rd not
     - Ret
   * - jalr with rd a link register and rs1 not, or rd equal to rs1
     - IndCall
   * - jalr with both link registers and rd not equal to rs1
     - RetCall
   * - c.jr (Ret when rs1 is x1 or x5), c.jalr (IndCall, RetCall when rs1 is x5)
     - as jalr

Stored targets keep bits 20 to 1 of the target and a carry state (same, plus one, minus one) for
bits 47 to 21, relative to the start PC of the block that holds the CFI. Every direct branch and
jal reaches within that range. A target out of range is not stored.

Prediction pipeline
-------------------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - stage
     - work
   * - S0
     - PC register. The micro-BTB is searched and the next PC is chosen in the same cycle, with a
       return's target from the return stack. The history takes the micro-BTB's conditional
       outcomes and the return stack its call or return. Read requests go to the BTB, both bimodal
       arrays, the TAGE tables and the indirect tables, hashed from the PC and the history before
       the block. The block is allocated in the FTQ, and when the FTQ holds no unfetched block it
       enters F0 in the same cycle.
   * - S1
     - SRAM data out, tag compares of the BTB, TAGE and indirect tables, registered.
   * - S2
     - Final prediction: BTB branches, directions from TAGE, targets from the BTB, the return
       stack or the indirect predictor. If the final next PC, end offset, taken bit, branch slots
       or history bits differ from S0's, S2 overrides: S0 and S1 are squashed, history and return
       stack are rebuilt from the block's checkpoint with S2's outcome, and the new PC enters S0 in
       the next cycle, which costs two bubbles. The FTQ entry is rewritten with the final
       prediction and the metadata, checkpoint included, is written to SRAM.

The micro-BTB holds block entries like the main BTB: a partial tag of the packet address, the cut
bit and two slots with offset, kind, stored target and a two-bit counter for conditional slots. A
slot is used only when its offset is at or after the start halfword. The micro-BTB is trained at S2
whenever the final prediction differs from its own, and its counters from commit updates. A S0 PC
that misses the micro-BTB predicts fall-through to the next packet.

The main BTB is set associative with partial tags and holds one block entry per way. The partial
tag folds the packet address above the set index and carries the block's start halfword in its top
bits, so that blocks starting at different halfwords of one packet have entries of their own and a
block entered mid-packet never overwrites the branches of the block before it. The micro-BTB tags
its entries the same way. A hit needs a matching tag and at least one valid slot. In S2 a BTB
hit gives up to two branches. Conditional branches take their direction from TAGE, whose base is
the bimodal P bit at the slot offset. Jumps and calls are taken with the stored target, returns
with the return stack's top, and indirect jumps (Ind, IndCall) with the indirect predictor's
target, or the stored one when it misses. A false hit is repaired at pre-decode.

When the first slot ends the block taken and the second slot is a conditional branch behind it
that the arrays predict taken, the prediction also carries that branch's offset. It lies outside
the block, so it adds no history bit and never raises an override, but it lets pre-decode keep the
branch's direction when the taken end turns out to be a false hit. Take a loop body whose first
instruction was a jump (``j`` at halfword 3) and is rewritten into an add, with the loop branch at
halfword 11. Until the commit of the new code rewrites the BTB entry, every pass hits the old
jump, and pre-decode ends the block at the loop branch, taken, instead of letting it fall through.
With a slow back end the FTQ predicts the next 48 blocks before that commit, so without the
carried direction every one of those passes mispredicts.

The bimodal predictor holds a split two-bit counter per packet row and halfword position. The P bit
is the predicted direction, the H bit the last outcome, and the counter is weak when H differs from
P. An update with outcome t sets H to t, and sets P to t when the prediction was wrong and the
counter was weak. Both arrays start at zero (strongly not taken).

Direction predictor
-------------------

TAGE predicts the directions of a block's two BTB slots. Its base is the bimodal predictor, and
its tagged tables (numbered 0 to T-1 from the shortest history) hold rows of two slots that match
the BTB's slot 0 and slot 1. Each slot holds a 12-bit tag, a signed three-bit counter (-4 to 3,
taken when at least 0) and a useful bit. A row is 32 bits, one SRAM word.

Let ``a`` be bits 47 to 1 of the block's start PC, and ``fold_W(x)`` the XOR of the W-bit chunks of
``x`` (bit ``i`` of ``x`` goes to bit ``i mod W``). With ``I`` index bits (10 large, 9 small) table
``t`` uses::

    index_t = fold_I(a) ^ F_idx[t]
    tag_t   = fold_12(a >> I) ^ F_tag0[t] ^ (F_tag1[t] << 1)     (12 bits)
    bank    = index_t[1:0], row in the bank = index_t[I-1:2]

where the folds are taken from the history before the block (next section).

For each slot the provider is the longest table whose tag matches, and the alternate is the next
longest match below it, or the base when there is none. A provider entry is new when its counter
is 0 or -1 and its useful bit is clear. The slot's direction is the provider's, except that a new
provider gives way to the alternate while the global use-alternate counter (signed four bits,
reset to 0) is at least 0. Without a provider the base decides. The metadata keeps, per slot, the
provider, its counter and useful bit, the provider and alternate directions, the direction used,
and the tables whose entry had a clear useful bit.

A committed block updates TAGE for each slot ``s`` whose pre-decoded CFI is a conditional branch
at or before the block's end, when slot ``s`` was predicted at the same offset (otherwise the slot
was predicted for another branch, and only the base learns). With outcome ``o``:

- A new provider whose direction differs from the alternate moves the use-alternate counter up
  when the alternate was right and down when it was wrong, saturating.
- The provider's counter moves toward ``o``, saturating. When the provider's and the alternate's
  directions differ, its useful bit is set if the provider was right and cleared if not.
- When the direction used was wrong and the provider is not the last table, an entry is
  allocated in every table above the provider (every table without one) whose useful bit was clear
  at prediction, with the new tag, counter 0 for taken or -1 for not taken, and useful bit clear.
  If no such table exists, the useful bit of slot ``s`` is cleared in every table above the
  provider.
- Every 2^14 committed blocks that have a slot to train (whether or not the no-change filter or a
  full queue stops the update), every useful bit of every table is cleared. The clear walks the
  rows of each table through its update queue, one row entry at a time when no commit update
  arrives, so it keeps the order of updates to one row.

We allocate in every free table above the provider, not only in the shortest one. With a single
allocation, two branches whose entries share a row and slot of the shortest free table keep
replacing each other there and never reach a longer history, and a branch that needs a long
history takes one mispredict per table to get there.

Other changes were run in the reference model (``make ref-mpki``) and not taken. A pseudo-random
skip of the first free table also ends the thrash of two branches in one slot, but costs
``threebr`` and ``sort`` in the small build. Allocating in exactly two tables thrashes ``bankloop``
in the large build. The branch offset in the tag, path bits of taken CFIs in the index, a longer
table 1 (which the indirect predictor shares) and a stronger counter on allocation gained nothing
on the programs that miss the gshare ratio, or lost on others.

Table 0 keeps 8 bits of history in the large build, the shortest length that the requirements
allow there, and 4 bits in the small build, whose requirement caps only the longest history. A
table 0 of 4 bits learns a branch that follows the last few branches from fewer patterns. It lowers
the model's MPKI on ``sort``, ``recurse``, ``threebr``, ``treewalk`` and ``databranch``, and raises
it on ``bytecode``, ``dispatch``, ``deeprec``, ``looplong`` and ``loopskip``. With 8 bits in the
small build, ``sort_small`` rose from 0.683 to 0.702 times the gshare's MPKI, over the limit of
0.7, so the small build keeps 4.

When both slots of a block move the use-alternate counter, slot 0 moves it first. A table that
made no read for a prediction (TAGE disabled, or the sweep running) has no provider and no free
entry in the metadata. Such a slot, when mispredicted, clears the useful bit of every table in the row and
slot that the block's own index names, computed from its checkpoint as for every update.

A table's entry is changed by a read-modify-write of its row through the table's update queue. The
write keeps the other slot as read. A provider whose tag no longer matches at the read is left
alone. An allocation overwrites the slot whatever tag it holds, unless the read finds the slot's
useful bit set, and then the slot is written back unchanged. The free bits were taken at
prediction, and an older update of the same row can have set that bit since. Without the check,
two branches that share a row and slot of one table keep overwriting each other's entry. An
allocation whose read finds its own tag in the slot moves that entry's counter toward ``o``
instead, keeping its useful bit. The entry was allocated by an earlier mispredict of the same
branch and history that committed after this block was predicted. Had this block been predicted
after that allocation, the entry would have provided for it and been trained, whereas writing it
again would reset the counter once for every block in flight. Neither check applies where every
update lands before the next prediction. The reference model applies neither, even when it is
scored at the design's update timing. The base bimodal arrays learn from every conditional
branch, as described above.

Loop predictor
--------------

The loop predictor recognizes a conditional branch that goes one way a fixed number of times and
then the other way once, and predicts the exit. It has 32 entries (16 small) in flops, searched
associatively. An entry is tagged by the branch's own address, so that a loop body entered at
different halfwords of its packet still trains one entry:

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - field
     - bits
     - meaning
   * - valid
     - 1
     - the entry holds a branch
   * - tag
     - 12
     - ``fold_12(a_packet)``, where ``a_packet`` is bits 47 and down of the packet address above the packet offset
   * - offset
     - 4 (3 small)
     - the branch's slot offset in its packet (the halfword that holds its last parcel)
   * - dir
     - 1
     - the direction that continues the loop
   * - trip
     - 10
     - continuing outcomes between two exits, as last seen at commit
   * - committed
     - 10
     - continuing outcomes since the last committed exit
   * - spec
     - 10
     - continuing outcomes predicted since the last exit, on the predicted path
   * - conf
     - 2
     - confidence, confident at 3
   * - age
     - 3
     - replacement age, free for allocation at 0
   * - in_sync
     - 1
     - ``spec`` is exact for the next block
   * - exit_seen
     - 1
     - out of sync, an exit was predicted after the marker
   * - mark
     - 7
     - FTQ index with its wrap bit: the last block that advanced the entry when in sync (the
       youngest block in flight at its resync), the marker when out of sync
   * - mark_live
     - 1
     - ``mark`` names a block that has not yet retired
   * - clean
     - 1
     - no outcome of the branch has been committed since the entry's last resync

Beside the entries, a list of the two most recently advanced entries (``recent``, each an entry
number and a valid bit, ``recent[0]`` first) picks the entries that a block checkpoints. Reset
clears every valid, age and in_sync bit and both ``recent`` valid bits, and the FTQ's wrap bits
start at 0.

Lookup in S1. The block in S1 compares its packet's tag with every valid entry, using its PC alone.
For each halfword ``h`` at or after the block's start, the entry whose offset is ``h`` (at most one
matches) gives the halfword a hit, its entry number, whether it is confident, whether it predicts
(confident and in sync), and its prediction: ``dir`` while ``spec`` differs from ``trip``, and the
exit (``!dir``) when they are equal. These values already include the S2 advance of the same cycle
(below), so loop blocks that follow each other in consecutive cycles count every iteration. A
redirect that cancels the advance squashes the S1 block as well, so the values can take the S2
block's step in that cycle without a check of the redirect. They do not include what the cycle's
retirement does, so an entry that the cycle's training frees or allocates is still seen as it was at
the start of the cycle with that advance. The direction of a halfword that does not predict, and the
metadata's direction of a leading slot whose prediction was not there, are left open, because
nothing uses them. The
BPU takes a BTB slot's loop prediction by selecting the slot offset's halfword. A conditional slot
uses it when the halfword predicts, the loop enable bit is set and the usefulness counter (below) is
at least 0, except that slot 1 yields to a confident entry on slot 0. The loop prediction then
replaces the corrector's and TAGE's for the slot. The halfword values, the loop enable and the
usefulness test are registered for S2.

Binding in S2. The block in S2 selects the registered halfword values by the offsets of its final
prediction's conditional slots (the slots that lie inside the block, slot 0 first). An entry so
selected is bound to that slot and is one of the block's own entries. The leading slot is slot 1
when only slot 1's entry is confident, and slot 0 otherwise. The metadata keeps the hit and entry
number of each slot, and of the leading slot whether its entry was confident, whether its
prediction was there and whether it was used, the direction it predicted, and the direction that
TAGE and the corrector gave the slot.

Checkpoint. Each block's metadata also keeps two checkpoint records, each with a valid bit, an entry
number and the entry's ``spec``, ``in_sync`` and ``exit_seen`` before the block. The candidates are,
in this order, the leading slot's own entry, the other slot's own entry, ``recent[0]`` and
``recent[1]`` (a ``recent`` entry that is also an own entry appears once). The records take up to
two candidates, the confident ones first and then the others, each group in the order above, so a
block with one candidate or none keeps one record or none. The candidates, their confidence and
their saved state are those of the table and ``recent`` at the start of the block's S2 cycle, before
that cycle's retirement acts, and an own entry that is no longer valid then (freed by a commit since
the lookup) is no candidate. For example, a block whose own entry belongs to a body branch that is
not confident keeps the loop's confident entry from ``recent`` and then its own entry. Confident
entries go first because only they predict, and an entry that is not confident resyncs at its marker
without cost.

Usefulness. A loop entry can become confident on a branch whose trips merely repeated a few times,
and then override a TAGE that was right. A signed 4-bit counter (-8 to 7, -1 after reset) keeps the
loop predictor's record against TAGE and the corrector. At commit, a leading slot whose loop
prediction was there and differed from the direction that TAGE and the corrector gave moves the
counter up when the loop's direction was right and down when it was wrong, saturating. The counter
is a flop and is not restored at a redirect.

Speculative advance. The block advances its own entries in S2 by the final prediction of their
slots, unless a back-end or pre-decode redirect in the same cycle squashes it or names it (a block
that a redirect names is restored in the next cycle instead). The overridden block of an S2
override advances. A slot at or before the block's final end steps its entry: a continuing outcome
adds one to ``spec``, an exit sets it to 0, and a ``spec`` that would pass 1023 stays at 1023. An
in-sync entry then records the block in ``mark`` and sets ``mark_live``. An out-of-sync entry
advances only for a block younger than its marker, and an exit also sets ``exit_seen``. A bound
entry that does not lead advances too, although it predicts nothing for the block, as the inner
branch of a two-branch packet does in ``recurse``. An entry is advanced when the block steps it,
so an out-of-sync entry that a block older than its marker leaves alone is not. ``recent`` then
takes the first two distinct entries of the advanced entries (leading slot first) and the old
``recent``, confident ones first in that order, then the others in that order, with the confidence
of the start of the cycle. An entry that the cycle's training frees or that the cycle allocates
leaves ``recent`` after this pick, so the list can hold one entry or none until the next advance.
We order it this way to keep the commit training off the path into the list: the design registers
the cycle's freed and allocated entries and masks the list with them one cycle later.

Recovery. A pre-decode or back-end redirect naming block ``B`` acts in the cycle in which the FTQ
returns ``B``'s checkpoint (the cycle after the redirect). An override acts on nothing, because the
overridden block advanced with its final prediction and the squashed blocks in S0 and S1 advanced
nothing. ``B``'s step of an entry is ``B``'s corrected outcome of the entry's branch (continuing,
exit, or none when the branch lies behind ``B``'s corrected end, or ``B`` has no instruction). It
applies to ``B``'s own entries and to the valid entry whose tag is that of ``B``'s packet and whose
offset is the redirect's offset, found by address in the table whether or not ``B`` recorded a
hit. Every other entry has no step.

- A valid entry that a checkpoint record names and that the record saved in sync takes the saved
  ``spec`` advanced by its step, is in sync with ``exit_seen`` clear, and records ``B`` in ``mark``
  (live).
- A valid entry that a record saved out of sync names, that is in sync at the start of the restore
  cycle (so it has resynced since ``B``'s S2) and whose ``clean`` bit is set, takes ``committed``
  plus the saved ``spec`` (the saved ``spec`` alone when the record saved ``exit_seen``,
  saturating at 1023), advanced by its step. It is then in sync with ``exit_seen`` clear and
  records ``B`` in ``mark`` (live). Its marker at ``B``'s S2 was older than ``B`` and has retired
  since, and no outcome has reached ``committed`` after it, so ``committed`` counts the outcomes up
  to that marker and the saved ``spec`` those after it, up to ``B``.
- Every other entry that is out of sync, or whose ``mark`` is live and at or younger than ``B``, is
  out of sync afterwards, with ``B`` as its marker, ``spec`` 0 and ``exit_seen`` clear. A record
  saved out of sync gets this rule too, unless the second rule takes it. The entries that were in
  sync count in LOOP_DESYNC.
- Every other entry stays in sync and advances ``spec`` by its step. This is how a mispredicted
  loop branch in a block that missed the BTB gets its corrected outcome.

When the redirect names the block in S2, which did not advance, its loop metadata is formed again in
the restore cycle from the registered halfword results and the table. After every restore,
``recent`` holds, in record order, the entries that the first two rules above put in sync. Any other
record's entry leaves the list, because it is out of sync afterwards or was freed since the block's
S2, which the restore leaves alone. Comparing FTQ indices with their wrap bits, index ``x`` is
younger than ``y`` when their wrap bits are equal and ``x > y``, or differ and ``x < y``.

The checkpoint of the recently advanced entries is what keeps a loop in sync while its body keeps
mispredicting. In ``databranch`` the loop body holds four data-dependent branches and the
period-four branch ``(i & 3) == 1``, which the loop predictor predicts. Each mispredict of a data
branch squashes the blocks after it, among them the last block that advanced the period-four
branch's entry. That entry is confident and was advanced last, so it is in the data branch block's
checkpoint, and the restore gives it back its count instead of leaving it out of sync until the
marker commits.

Retirement and resync. The FTQ reports every block as its update pointer passes it, in order, at
most one per cycle, with the block's commit update when it has one. A retirement in the cycle of a
restore acts after the restore, so an entry that the restore takes out of sync waits for ``B``.
When the retiring block is an entry's ``mark``, ``mark_live`` clears, and an out-of-sync entry
becomes in sync with ``spec`` set to ``committed + spec`` (``spec`` alone when ``exit_seen``,
saturating at 1023), after the retiring block's own training, and ``exit_seen`` clears. A resync
sets ``clean``, and any training of the entry or its allocation clears it, the resync acting after
the training of the same cycle. Every
advance of a block older than the marker has by then reached ``committed``, and ``spec`` counted
the younger ones. The entry takes the youngest block allocated in the FTQ as its ``mark``, live
unless that block is the one retiring. The new count includes the advances of blocks still in
flight, some of them perhaps on a wrong path, so a restore of any of them must go through the rules
above instead of leaving the entry as it is. In ``loopskip``, whose random body branch mispredicts
about every other pass, keeping the old marker put the count a few passes ahead and cost most of the
exits. When a resync and an S2 advance of the same entry meet in one cycle, the entry takes the
resync and then the advance. The block in S1 in that cycle sees the entry as it was, so it gets no
loop prediction when the entry was out of sync.

An in-sync entry whose ``mark`` is not live has no advance in flight, so after the training and
resync of each cycle its ``spec`` takes ``committed``. This repairs a count that missed the pass of
a block whose BTB entry did not hold the branch, which trained the entry at commit without having
advanced it.

Training. A committed block trains every valid entry whose tag and offset match one of its
executed conditional branches (pre-decode summary, at or before its end). A continuing outcome
adds one to ``committed``, and when ``committed`` would pass 1023 the entry is freed (valid and age
cleared). An exit compares ``committed`` with ``trip``: equal raises ``conf`` (saturating), and
otherwise ``trip`` takes ``committed`` and ``conf`` clears. An exit with ``committed`` equal to 0
frees the entry instead, because such a branch is no loop. ``committed`` then restarts at 0. The
block's loop prediction belongs to the branch at the offset of the leading slot, and the entry that
the metadata names for that slot is changed by it only while that entry still holds the branch.
When the prediction was there and right while the direction of TAGE and the corrector was wrong,
``age`` rises by one (saturating). A loop prediction that was there and wrong clears ``conf``, after
the exit's own training. LOOP_RIGHT, LOOP_WRONG and LOOP_LOST (confident but not predicting) count
that branch from the metadata alone, whatever the entry holds by the time the block commits.

Allocation. A committed conditional branch that no valid entry holds, whose direction from TAGE
(``taken`` in its TAGE metadata, or not taken when no slot was predicted at its offset) was wrong,
allocates the lowest-numbered entry whose age is 0 and is not trained in the same cycle: valid, the
branch's tag and offset, ``dir`` the opposite of the outcome (the outcome is taken to be an exit),
``trip``, ``committed`` and ``conf`` 0, ``exit_seen`` clear, ``age`` 7. The entry starts out of
sync, with ``spec`` 0 and the youngest block allocated in the FTQ as its marker, so that blocks
predicted before the allocation never advance it. When that block is the one retiring, the entry
starts in sync. An allocation wins over an advance of the same entry in that cycle, whose block is
then older than the marker. When no entry can be allocated, because none has age 0 or each one at
age 0 was trained in the same cycle, every entry's age falls by one instead. At most one entry is
allocated per block, for its first such branch.

The loop enable bit of CTRL stops predictions only. A disabled loop predictor goes on advancing,
recovering, training and allocating, so it predicts as soon as it is enabled again.

Statistical corrector
---------------------

The statistical corrector checks TAGE's direction against a sum of signed counters and inverts it
when the sum disagrees strongly. It has a bias table and three history tables, each of signed
6-bit counters (-32 to 31), and a counter's vote is ``2c + 1``. A row holds four counters. Every
table has four banks of 64 rows (16 small):

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - table
     - index of slot ``s``
     - row holds
   * - bias
     - ``x = fold_K(a)``, bank ``x[1:0]``, row ``x[K-1:2]``
     - counters for slot 0 and 1, each for TAGE direction not taken and taken
   * - history ``t`` (0 to 2)
     - ``index_t`` of TAGE table ``t``, bank ``index_t[1:0]``, row ``index_t[R+1:2]``, half the
       XOR of the bits of ``index_t`` above ``R+1``
     - counters for slot 0 and 1, each for half 0 and half 1

``K = R + 2`` and ``R`` is 6 (4 small), so each table holds 6,144 bits (1,536 small), 24,576
in all against TAGE's 196,608 (6,144 against 65,536 small). The history tables use the index
of the three shortest TAGE tables, folds included, so the corrector keeps no history of its own,
and its banks are the TAGE table's banks. Each table is read in S0 beside TAGE, and each has its
own update queue with the TAGE tables' rules, two entries deep instead of four. The shallower
queues keep the loop predictor and the corrector within their flop budget.

Prediction. In S1, for each slot and each TAGE direction ``d``, the sum ``S_d`` adds the votes of
the bias counter for ``d`` and of the three history counters (-252 to 252). The corrector's
direction is taken when ``S_d`` is at least 0. TAGE's direction is inverted when the corrector's
direction differs from it and ``|S_d|`` is at least the threshold of the confidence class: ``θ``
for a weak TAGE direction, ``2θ`` for a strong one. A TAGE direction is strong when it came from a
provider (not the alternate or the base) whose counter is 3 or -4. Every sum and comparison is made
before TAGE's direction is known, and the final direction only selects among them. With TAGE
disabled, the base direction stands for TAGE's and is weak. The metadata keeps, per slot, whether
the corrector read, ``S_d`` of the direction TAGE gave, and whether it inverted.

Training. A committed conditional slot with a corrector read, trained by TAGE's rules (the slot
was predicted at the branch's offset), moves its four counters toward the outcome when the
corrector's direction was wrong or ``|S_d|`` was below ``θ``. The counters are changed by a
read-modify-write of their rows, which keeps the other counters as read. ``θ`` (8 bits, 24 after
reset, between 1 and 255) adapts with a signed 6-bit counter ``tc``: on such a slot where the
corrector's direction differed from TAGE's, a wrong corrector direction adds one to ``tc`` and a
right one with ``|S_d|`` below ``θ`` subtracts one. When ``tc`` reaches 31, ``θ`` rises by one, and
when it reaches -32, ``θ`` falls by one; ``tc`` then restarts at 0. Slot 0 goes first when both
slots of a block move it, and slot 1 then compares its ``|S_d|`` with the ``θ`` that slot 0 left,
for its counters too. ``θ`` and ``tc`` are flops and are not restored at a redirect.

The corrector enable bit of CTRL stops its reads, so a disabled corrector inverts nothing and, with
no sums in the metadata, trains nothing.

Final direction. A conditional slot takes the loop predictor's direction when a confident, in-sync
entry is bound to it, the loop predictor is enabled and its usefulness counter is at least 0, else
TAGE's direction as the corrector leaves or inverts it.

Global history
--------------

The global history is the sequence of conditional-branch outcomes along the predicted path, one bit
per branch (1 taken), newest first. A block contributes the conditional branches among its CFIs
up to its end, in program order, at most two bits. The design keeps it in a circular buffer of
1024 bits (256 small) with a pointer that advances by the number of bits added, so no in-flight
block's bits are overwritten. Reset clears the buffer, the pointer and the folds.

Each TAGE table keeps three folds of its newest ``L`` bits (``L`` its history length), of widths
``I``, 12 and 11. The fold of ``L`` bits ``h[0]`` (newest) to ``h[L-1]`` into ``W`` bits is the XOR
over ``i`` of ``h[i]`` placed at bit ``i mod W``, so adding a bit ``b`` turns a fold ``f`` into
``rotl1(f) ^ b ^ (h[L-1] << (L mod W))``, where ``h[L-1]`` is the bit that leaves the window. The
history before the first block after reset is all zeros, and so are the folds.

A block's checkpoint is the pointer and every fold before the block. In S0 the history takes the
bits of the micro-BTB's prediction. At an override, the history is set to the block's checkpoint
with S2's bits added. At a pre-decode or back-end redirect naming block ``k``, it is set to ``k``'s
checkpoint with ``k``'s corrected bits added: the conditional branches of its pre-decode summary
at or before its corrected end, each not taken except a taken branch at the end. The restored folds
feed the index of the first block after the redirect. The return stack is restored in the same way.

Pre-decode keeps the history exact: a block whose conditional branches up to the predicted end
are not the predicted conditional slots (in number, and each outcome bit), or whose taken end's
return-stack action (push, pop, pop and push, none) differs from the predicted kind's, is
redirected with its predicted end, outcome and target unchanged, so that history and return stack
are restored with the right bits and action.

A back-end redirect's corrected bits are the conditional branches before the named offset, not
taken, followed by the named instruction's own bit when it is a conditional branch: its outcome
for a Mispredict, and none for Replay, Trap and Restart, which end the block before it. Within one
cycle a restore comes first, then the restored block's corrected bits and action, then the bits
and action of a block that S0 sends on in the same cycle.

Return stack
------------

The return stack has 32 entries (16 small) of 47-bit return addresses, a top pointer and a depth
that counts valid entries up to the size. A push advances the pointer (wrapping), writes the entry
there and raises the depth unless it is full, so an overflow overwrites the oldest entry. A pop
moves the pointer back and lowers the depth unless it is zero. A block applies at most one
action, from the kind of its taken end: Call and IndCall push, Ret pops, RetCall pops and then
pushes. The pushed address is the halfword after the call, ``packet base + 2 x (slot offset + 1)``.

A return is predicted with the top entry when the depth is not zero, else with the BTB's target.
RetCall takes the top entry before its push. The micro-BTB's return takes the top in S0, and S2
compares it with the final prediction like any target.

A block's checkpoint is the pointer, the depth and the top entry before the block. A restore (at
an override, a pre-decode or a back-end redirect of block ``k``) sets the pointer and depth, writes
the top entry back at the pointer, and then applies ``k``'s corrected action. Entries below the top
that a wrong path overwrote stay overwritten. Unpredicted returns and indirect jumps are left to
the back end, and pre-decode raises no redirect for them.

Indirect predictor
------------------

The indirect predictor has three tagged tables of 256 entries (128 small), each bound to the folds
of one TAGE table (tables 1, 3 and 5 large, 1, 2 and 3 small). An entry holds a valid bit, a 10-bit
tag, a two-bit confidence counter and a 47-bit target. With ``J`` index bits (8 large, 7 small)
and the bound table ``m``::

    index = fold_J(a) ^ fold_J(F_idx[m])
    tag   = fold_10(a >> J) ^ fold_10(F_tag0[m])
    bank  = index[1:0]

A block whose predicted taken end is Ind or IndCall takes the target of the longest table with a
valid matching entry, else the BTB's. When the committed block's taken end is Ind or IndCall, with
its committed target:

- a provider with the right target raises its counter; with a wrong target it lowers a non-zero
  counter, or replaces the target when the counter is 0;
- when the predicted target was wrong, one entry is allocated in the shortest table above the
  provider whose entry was invalid or had counter 0 at prediction, with counter 0.

A row holds one entry, so every indirect update is a plain write built from the metadata. Each
bank keeps valid, tag and counter in one SRAM and the target in another, so that a counter change
leaves the stored target alone.

Predictor arrays and updates
----------------------------

Every predictor array is split into four banks by the low bits of its index, so that a prediction
read uses one bank per array per cycle. After reset every array is cleared by a sweep of zero
writes, and until the sweep ends the BPU predicts fall-through.

The FTQ sends one update per committed block, in commit order, at most one per cycle. An update that
would change nothing, judged from the prediction-time values in the block's metadata (for the
bimodal arrays also from the write counts given below), is not sent.
The rest enter a small queue per array. A queued update is a read-modify-write of one row, or a
plain write where the row holds one entry and the update has all of it. The BTB's updates are
read-modify-writes of their set (below). An update issues in a cycle in which prediction does
not read its bank. Updates to different rows issue out of order and updates to one row stay in
order. A queue issues to every bank that the prediction read of the cycle does not use, one entry
per bank, and a bank takes the oldest of its entries that may issue. An entry stays in its queue
slot until it retires, and the queue keeps the order of its slots in an age matrix, so a
prediction read changes only which entries leave. An update's wait counts from its entry into the
queue and goes on through its read. An update that has waited eight cycles holds S0 for one
cycle: no block moves from S0 and no prediction read is made, so every aged entry takes its bank
and no prediction ever sees a partial read. A read-modify-write that is aged at its read is still aged at its write, so
it holds S0 for both.

A redirect target never waits for an update, and neither does the block after the target of a
back-end redirect, because the redirect budgets have no cycle to spare. S0 does not hold in the
cycle after a redirect, in which the target is in S0, nor in the second cycle after a back-end
redirect, in which the block after the target is allocated and read. A target that straddles two
packets needs that second block in cycle 2, because the target's micro-op comes with it (see
"Fetch pipeline"). Only back-end redirects have the second cycle, because only their penalty has a
limit. Pre-decode redirects and overrides are far more frequent, and a second cycle after each of
them would keep aged updates off their banks more often. An update that lands later counts
against the design in the MPKI limits (see "Targets and how they are measured").

In these cycles an aged update whose bank the prediction reads stays in the queue, and an aged
update of another bank goes as usual. The redirect cycle itself makes no prediction read, so a
prediction read meets an aged update only in the two cycles after a cycle without one, and an
aged update is passed over at most twice in a row before S0 holds for it. For example, an update
that reaches its eighth cycle in the cycle after a back-end redirect, on the bank that the target
and the block after it both read, issues in cycle 3, and the two blocks are allocated in cycles 1
and 2 as the budget requires. A stream of redirects therefore delays an update but never stops
it. With wait limit ``W`` and ``D`` queue slots, a read-modify-write retires within ``W + 6D - 1``
cycles of its push and a plain write within ``W + 2D - 1``, which is 31 and 15 cycles for a queue
of four. ``make formal`` proves the bound for a queue of three and checks it in simulation for a
queue of four.

An update that meets a full queue is dropped and counted in UPDATE_DROP in the next cycle, once
however many arrays drop it. A queue is full when every entry stays, so an update that arrives
while an entry retires takes that entry's slot. The bimodal arrays and the BTB have one queue
each, and so does every TAGE table and every corrector table. The corrector's queues hold two updates, the others four. The three indirect tables have one queue each and share a store of four pending
targets, and an update that finds the store full is dropped like one that meets a full queue.

The bimodal queue has two holding registers in front of it. An update that meets the full queue
waits there, and the oldest held update enters the queue ahead of any newer one, one per cycle,
so only an update that finds the queue and both registers full is dropped. A single lost update
can flip the P bit of an alternating branch for good, because the counter then sees two equal
outcomes in a row. The TAGE tables have no such registers.

Each bank makes one access per cycle, and a read-modify-write takes two of them at least two
cycles apart, so entries for one row retire at most one per three cycles. A bank keeps up with its
updates while, over any stretch of N predicted blocks, its prediction reads plus twice its updates
come to at most N. A loop of a multiple of four blocks in consecutive packets, each block with
one conditional branch whose counter every update changes, meets this for the bimodal arrays, and
their queue drops none of its updates once the FTQ runs at the commit rate. The TAGE tables spread
their rows by hash, and their drops are reported, not bounded.

The pre-decode summary runs from the block's start to its packet end, so it can list a CFI behind
the block's taken end. Such a CFI was not executed: it enters the BTB entry but trains no counter.
The BTB is written when the committed block has a CFI and it missed the BTB, was redirected by
pre-decode or the back end, or its predicted slots differ from the pre-decoded ones up to the
block's end. The entry is
built from the pre-decode summary, with indirect targets from the committed next PC. The update
reads the four ways of its set and writes the way that holds the block's tag with a valid slot.
When no way does, it writes the lowest way without a valid slot, else the hit way, or a
pseudo-random victim for a block that missed. A set therefore never holds one tag in two valid
ways, and a block never evicts another while its set has an empty way. In a loop whose body
packet holds three blocks, a random victim evicted the entry of the loop branch's block while two
ways stood empty, and the passes predicted before the next write all mispredicted. A tight loop shows why the read is needed. Its
block misses the BTB on every pass that is predicted before the first write lands, and each of
those passes commits as a miss. Without the read, each one would take a victim way of its own.

The bimodal arrays take one update for each conditional branch that the block executed (slot
offset at or before its end), unless the captured P and H already equal the outcome and no counted update of the branch's bucket (below) can have landed after the block's
read. The micro-BTB counters, which are flops, train on the same executed branches with no filter.

About 48 blocks are in flight between a block's prediction and its commit, so the captured P and H
of a loop branch are often older than the last update of that counter. Take a loop exit that
writes H to 0: the taken updates of the next pass were predicted before that write, captured
P = H = 1, and would all be skipped, leaving the counter weak and the next exit flipping P. The
bimodal predictor therefore counts the updates that change a counter. A branch update is counted
when the captured P and H differ from the outcome or were not captured. Counts are kept per
bucket, 64 in all (32 small). A bucket is named by the two bank bits and by the low row bits, as
many as the position has (four, three small), XOR the halfword position with its bit order reversed.
Each bucket has two counts modulo 8. ``queued`` moves when a counted update enters the queue and
``written`` when that update is written. A block captures, for each slot, the ``written`` count
of the slot's bucket as its row read saw it (S1 for the read made in S0). At commit a branch is
stale when the ``queued`` count of its bucket differs from the captured one, and then it is sent
even if the captured P and H equal the outcome. A branch sent only because it is stale is not
counted, so that the resends of a loop running ahead of its commits do not keep each other going.
Because the bucket takes the position, the branches of one packet mostly keep buckets of their own,
so an alternating branch does not mark its neighbours stale. A count that wraps by exactly eight can
still let a stale branch be skipped, which costs training but never correctness.

Fetch target queue
------------------

The FTQ is a circular queue of 48 blocks (32 small) with four pointers: update (the oldest block
whose commit update has not been sent), commit (``head``), fetch (the next block for F0) and
allocation. Flops hold the start PC, the prediction, the pre-decode summary written at F2, and
whether the block was corrected by a redirect. Each flop field is a separate array of at most
4,096 bits. The metadata, which holds the block's history and return-stack checkpoint, goes to
two single-port SRAM banks chosen by bit 0 of the entry index, with the other bits as the row. It
is written at S2 and read for the commit update. A redirect's read has the first claim on a bank,
then the commit read, then the writes. An S2 write whose bank the commit read takes is parked in
a one-entry buffer (index and metadata) and written in the next cycle. By then the commit read has
moved to the other bank, and the next S2 write goes there too. No block is committed in the cycle
after its S2, so the commit read never needs the parked block.

The commit read goes first because, with the FTQ full, S2 writes the entry that the commit read
freed three cycles before. The two then meet in one bank whenever two commit reads fell in those
three cycles. When the S2 write won, that pattern repeated itself and a full FTQ ran at one update
every other cycle, which took ``loop_crc`` down to 86.8 % of decode width. The design before used
four banks chosen by the two low index bits, which never meet in this way.

A back-end or pre-decode redirect reads the checkpoint of the block it names in the cycle it is
broadcast, addressed from the redirect itself, and the restored history reaches the index of the
target block in the next cycle. A redirect that names the block in S2 takes its checkpoint from
S2's registers, and one that names the parked block takes it from the buffer. No redirect can name
a block younger than the parked one that S2 has passed, so the parked write is never held up by a
redirect. The entry count is even.

Each bank holds half the entries at the metadata's full width, ``$bits(sq_pred_meta_t)``, and the
RAM wrapper tiles it onto ``fakeram_32x46`` macros (6.08 by 11.2 µm, 68.1 µm²), one per 46 bits.
The 358 bits of the metadata take 8 macros per bank in both builds, and the count follows the
width (16 macros up to 368 bits, 18 up to 414). The flops added are counted by ``make synth``
(the small build drops the metadata bits that are constant there), and their area is that of the
ASAP7 DFFHQNx1 cell (0.29 µm²).

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - organization
     - macros per build
     - macro area
     - flops added
   * - two banks of 24 rows (16 small) and a parked write (this release)
     - 16
     - 1,089.5 µm²
     - 335 (256 small), about 98 µm²
   * - four banks of 12 rows (8 small), the release before
     - 32
     - 2,179.1 µm²
     - none
   * - one bank of 24 rows (16 small), two consecutive blocks a row
     - 15
     - 1,021.4 µm²
     - about 670, about 195 µm²

The third organization was not built. It writes a row when the second block of a pair passes S2,
so the first waits in a buffer, and a commit read returns two blocks, so the second needs a
register of its own until its update goes out. One port then serves one write and one read per
pair, which leaves no spare cycle at one block per cycle, and by macros and flops alone its area
is about 30 µm² larger.

Synthesis puts the whole change, macros, flops and logic, at 97,542.1 to 96,731.2 µm² for the
large build and 45,897.1 to 44,955.8 µm² for the small one, so the parked write and its
multiplexers cost about 280 and 150 µm² of the 1,089.6 µm² that the macros save.

The predicted next PC of a block is the start PC of the following entry. The youngest entry has no
following entry, so the S0 PC stands in for it, both on the PC read port and in the fetch request.

A redirect naming block ``k`` moves the allocation pointer to ``k + 1``. After a back-end or
pre-decode redirect the fetch pointer is also ``k + 1``. After an override it moves back to ``k``
if fetch had already taken ``k``, so that ``k`` is fetched again with its final prediction. Block
``k`` takes its corrected end:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - redirect
     - end of block ``k``
   * - pre-decode, override
     - the end offset and outcome carried by the redirect
   * - back-end Mispredict, taken
     - the slot offset of the first pre-decoded CFI at or after the named offset
   * - back-end Mispredict not taken, Restart
     - the halfword before the target when the target lies in block ``k``'s packet after the named
       offset, else H-1
   * - back-end Replay, Trap
     - the halfword before the named offset; a block truncated at or before its start is empty

Commits arrive in order and never wait. The back end commits up to two blocks per cycle
(``CommitWidth``), the oldest uncommitted block and the one after it, so the commit pointer moves
by zero, one or two entries in a cycle. The update pointer trails the commit pointer, reading the
metadata of each committed block when its bank is free, and entries between the two stay allocated.
An empty block, or one without a pre-decode summary, sends no update.

The update path still takes one committed block per cycle. The update pointer frees at most one
entry per cycle, and the FTQ sends at most one update per cycle, so after a run of double commits
the committed blocks wait between the two pointers and the update pointer catches up one block at a
time. This holds until the metadata is reorganized for two updates per cycle together with the
prediction of block pairs.

The PC read port has two lanes (``CommitWidth``), so the back end can check the targets of two
delivered blocks per cycle. Each lane reads the start PC of its block and of the following entry,
or the S0 PC for the youngest block, from the flop arrays, as the single port did.

Fetch pipeline
--------------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - stage
     - work
   * - F0
     - Block start PC. ITLB search. Read addresses to the tag and data arrays.
   * - F1
     - Physical tag compare and way select. A miss goes to an MSHR and the block waits.
   * - F2
     - A register holds F1's block and packet. Pre-decode: start bit per halfword, edge
       instructions, CFI scan, target adders, check against the prediction. Writes the pre-decode
       summary to the FTQ. A mismatch is registered and becomes a redirect in the next cycle.
   * - F3
     - Alignment of up to decode-width instructions per cycle and RVC expansion. A block with more
       instructions takes further cycles.
   * - F4
     - RV64GC decode and fusion. Written to the micro-op queue at the end of the cycle.

Each stage boundary is a valid and ready handshake, so back pressure from the micro-op queue holds
the pipeline without loss.

The ITLB is fully associative in flops with 4 KiB, 2 MiB, 1 GiB and 512 GiB pages, ASID and global
tags, and the execute, user and PMP-execute attributes. Entries are also tagged with the effective
translation mode and with whether they were filled in machine mode, and they hit only when both
match the current context. A miss sends one request to the shared TLB and holds the block until the
response. A response with a fault is not installed, and the block takes the fault.

The instruction cache is virtually indexed and physically tagged, with 16 KiB per way (8 KiB small),
so index bits 13 and 12 come from the virtual address. Valid bits are flops, tags and data are SRAM.
The data array has one macro per way and half-line bank, one fetch packet wide. Four MSHRs track
misses, each with its own AXI ID. A second miss to a line in an MSHR waits on it. Refill beats are
written into the data array as they arrive, and the line becomes valid after its last beat. The
victim is the lowest invalid way of the set, else a pseudo-random way, never one that another
refill of the set will write. The first beat also writes the tag. A refill write takes its macro for
the cycle, so a fetch read of the same data macro, or of any bank of a way whose tag is written, is
blocked and issued again in the next cycle.

No beat is taken in cycles 1 and 2 after a back-end redirect, the cycles in which the redirect
target and the block after it are read (see Redirects), so neither read is blocked.
``axi_r_ready_o`` is low in those cycles, driven from two flops that the redirect sets rather than
from the fetch handshake, which settles too late. A beat that arrives then waits. For example, when
the first beat of a refill into way 0 arrives in cycle 1 and the target hits in way 0, the beat
waits until cycle 3 and the target still reaches F2 in cycle 3. Were it written in cycle 1, the
target would be read again in cycle 2, where it could meet the next beat as well.

The second cycle matters for a straddling target, whose first micro-op comes with the block after
it. That block is read in cycle 2 and must reach the F2 register in cycle 4, when S2 reports it,
because an override of a block still in F1 fetches it again. For example, were the first beat of a
prefetch to write the tag of way 0 in cycle 2, the block would be read again in cycle 3, an override
in cycle 4 would fetch it again, and its first micro-op would reach the port in cycle 10.

Next-line prefetch
~~~~~~~~~~~~~~~~~~

The instruction cache fetches the line after a demand miss before fetch asks for it. A demand miss
on line ``L`` makes ``L+1`` the prefetch candidate, and so does the first demand hit on a line that
a prefetch filled, so a run of sequential code keeps one line ahead of fetch with a single demand
miss at its start. For example, a miss at 0x80001000 requests that line and prefetches 0x80001040.
The first block that hits in 0x80001040 prefetches 0x80001080, and so on up to the last line of the
page at 0x80001fc0. The next page starts a new run with its own demand miss.

A demand miss counts as a trigger when an MSHR accepts it, whether the MSHR is new or already holds
the line. ``L+1`` is the physical line after ``L`` and uses the virtual set after ``L``'s. It must
lie in the same page as ``L``, by the page size of the ITLB entry that translated the block, so a
prefetch never touches a page that has not been translated and checked. A trigger on the last line
of a page makes no candidate.

The cache remembers the set and way of the last four lines that a prefetch filled. An entry is
removed at its first demand hit, when its way is allocated to another refill, and at fence.i. A
demand miss that finds its line in a prefetch MSHR turns that MSHR into a demand refill, because
the miss has already made the next candidate, and the line is not remembered.

There is one candidate at a time, and a newer trigger replaces it. The candidate is checked and
issued in three steps:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - step
     - work
   * - probe
     - The candidate's set is read from every tag way in a cycle in which fetch does not read the
       tag array and no refill writes a tag. The candidate waits for such a cycle, so the probe
       never delays fetch.
   * - check
     - In the next cycle the line is present when a valid way of its set holds its tag, and
       requested when an MSHR that fence.i has not discarded holds it. Either drops the candidate.
   * - issue
     - In the cycle after the check the candidate takes a free MSHR, unless a demand miss
       allocates in that cycle, fewer than two MSHRs are free, or an MSHR now holds the line.
       After a demand allocation the candidate goes back to the probe, because the line may be
       filled by the time the port is free again. In the other cases it is dropped.

A demand miss always has the first claim on the allocation port, and a prefetch always leaves one
MSHR free for a demand miss. Among MSHRs that have not sent their address yet, demand misses go
out on AXI before prefetches. A prefetch refill otherwise behaves like a demand refill: it uses the
same victim choice, writes its beats into the data array as they arrive and sets the valid bit after
its last beat. A bus error on a prefetch installs nothing and reaches only a demand miss that waits
on that MSHR. A demand miss on a line whose prefetch is in flight waits on that MSHR and sends no
request of its own.

fence.i drops the candidate and the list of filled lines, and discards a prefetch in flight like
any other refill. From the fence.i pulse to the next back-end redirect no candidate is made and
nothing is allocated.

CTRL bit 7 enables prefetch. While it is 0 no candidate is made and a waiting one is dropped, while
prefetches that already hold an MSHR complete. ICACHE_MISS counts demand misses only, including a
demand miss that waits on a prefetch in flight.

Pre-decode checks each block against its prediction when the block leaves F2. The redirect is
registered and reaches the arbiter in the next cycle, while the block is in F3, because pre-decode
settles too late in the cycle to feed the arbiter and every stage behind it. A redirect in the
cycle of the mismatch that squashes the block also drops its pending pre-decode redirect.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - finding
     - redirect
   * - an unpredicted jal or c.j at or before the predicted end
     - end at the jump, taken, to its target
   * - the predicted taken end is not a CFI (false BTB hit)
     - end recomputed as if nothing were predicted there, so a conditional branch behind it that
       S2 predicted taken ends the block, taken
   * - a direct CFI predicted taken with a wrong target
     - same end, taken, to the computed target
   * - a third CFI after the second within the predicted range
     - end cut after the second CFI
   * - the conditional branches up to the predicted end differ from the predicted conditional
       slots in number or outcome bits
     - same end, outcome and target; only history and return stack are restored

Returns and indirect jumps are not checked at pre-decode.

The decoder covers RV64I, M, A, F, D, Zicsr and Zifencei with the compressed forms, and fuses
lui and addi, and auipc and jalr, in adjacent lanes of one decode row. The micro-op classes and the
fusion rules are given in the interface document.

The micro-op queue is a flop FIFO with a head row that drives the port. A write into an empty queue
lands in the head row. The back end takes every offered micro-op when it asserts ready.

Behind the head row, the body holds the rest (32 micro-ops, 16 in the small build) in one bank per
decode lane, four rows deep. Queue position p lies in bank p mod W, row p / W, where W is the decode
width. A row written at the tail reaches its banks through one rotation by the tail position, and a
micro-op cache row of twice the decode width is written as two such slices on consecutive rows.
Whenever the head row is taken or empty, it reloads up to W micro-ops. Each bank gives the entry of
its first position at or after the read pointer, and the result is rotated back by the read
position. A bank that lies past the occupancy gives the input lane that the write rotation brought
to it instead, which is how a row from F4 reaches an empty head row in the cycle it is written. For
example, with the read pointer at 13 in the large build, head lanes 0 to 2 come from banks 5 to 7
of row 1, and lanes 3 to 7 from banks 0 to 4 of row 2.

Every input row is written into the body as well, and the read pointer then skips the positions
that went straight to the head row. A redirect removes a suffix of the queue in program order, so
the survivors are counted from the first killed position, and nothing is compacted.

Redirects
---------

The arbiter ranks the back end first, then pre-decode, then the S2 override, and broadcasts one
winner per cycle to the FTQ and every fetch stage. A back-end redirect names a block that has
delivered micro-ops, so it always wins. Every block in the fetch pipeline is younger than the named
block, except the rest of a micro-op cache hit, which belongs to the block it completes and can be
the named block itself.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - source
     - what each stage drops
   * - back end
     - every block younger than ``k``; in F3, F4 and the queue also the instructions of ``k`` after
       the named offset (Mispredict, Restart) or from it on (Replay, Trap); the rest of ``k`` in
       the register in front of F0, F0, F1 and the F2 register
   * - pre-decode
     - every block younger than ``k`` in S0 to S2, F0, F1 and F2; block ``k`` continues in F3 with
       its new end
   * - override
     - block ``k`` and everything younger, in S0, S1 and every fetch stage, except that a block
       ``k`` in the F2 register stays there with the final prediction, and a hit of ``k`` that
       waits in the queue keeps its micro-ops up to the S2-checked end, while the rest of ``k`` is
       cancelled or replaced (see "Ordering and the S2 result")

Redirect penalties are counted from the clock edge that samples a back-end redirect to the edge
that transfers the first correct micro-op, with the back end ready. The target is in S0 and F0 in
cycle 1, F1 in cycle 2, F2 in 3, F3 in 4, F4 in 5, and the micro-op is on the port in cycle 6.
A pre-decode redirect costs one cycle more than its stage suggests, because it is registered.

The target of a back-end redirect is the first block that F0 takes from the FTQ after the redirect.
A hold of S0 only delays it. An aged update never holds S0 in the two cycles after a back-end
redirect (see "Predictor arrays and updates"), so the target is allocated in cycle 1 and the block
after it in cycle 2 unless the FTQ is full. When an override fetches the target again, the block
that comes back is no longer a target, so it cannot make a partial hit of the micro-op cache.

The redirect of a micro-op cache hit's check goes to the arbiter in the cycle in which S2 reports
the block. When S2 overrides the block in that cycle, the override wins and the check's redirect is
dropped, because the block is then checked again against the final prediction or fetched again.
When S2 does not override it, the pre-decode redirect goes out, and the FTQ entry takes S2's
metadata and the redirect's end and direction.

When S2 finishes a block that sits in the F2 register, the block takes S2's prediction there. If
S2 overrides it, the override keeps the block (the broadcast's ``keep`` bit), squashes only the
younger blocks, and the FTQ's fetch pointer moves past it. This happens to every redirect target
that enters fetch through the empty-queue bypass, so an override of the target costs no refetch. An
override of a block still in F0 or F1 fetches it again. The
limit for an instruction-cache hit is 8 cycles.

Exceptions and fences
---------------------

A fetch fault produces one exception micro-op at the first instruction that the fault touches, and
fetch of that path stops until a redirect. The causes are an instruction page fault (translation
fault, missing execute or user permission, non-canonical PC), an instruction access fault (PMP,
bus error) and an illegal instruction from the decoder. For an edge instruction whose second half
faults, the micro-op has offset -1 and ``imm`` 2. A non-canonical PC faults without any memory
request.

fence.i clears every valid bit of the instruction cache and drops the data of refills in flight.
An MSHR that was in flight at the pulse never matches a new miss and installs nothing. From the
pulse to the next back-end redirect no refill is installed, and a back-end redirect in the pulse's
own cycle ends this stop at once, in the micro-op cache as well. A clear and a set of one valid bit
in the same cycle leave it clear. sfence.vma flushes the whole ITLB, and a TLB request outstanding
across it, or across a change of privilege, translation mode or ASID, is sent again.

Reset
-----

Reset clears every control flop, the history buffer and its folds, and starts the predictor
sweeps. The reset net drives only the reset pins of flops. S0 has a valid flop that reset clears,
and it loads ``boot_pc_i`` in the first cycle after reset, so the clock need not run while reset is
asserted. The boot block is allocated in the second cycle after reset and enters F0 through the
empty-queue bypass in the same cycle. The FTQ opens its allocation and fetch handshakes from a
reset flop in that cycle too. While reset is asserted no port takes or offers a transfer. The SRAM
contents and the return-stack entries are not reset and are never read before they are written or
swept. The block has one reset domain, so a reset always resets every unit together
with the outside devices.

Targets and how they are measured
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - target
     - limit
     - measured by
   * - delivery from the micro-op cache
     - at least 90 % of decode width over 10,000 cycles of loop code
     - ``make test`` (loop programs)
   * - redirect penalty
     - 4 cycles on a micro-op cache hit, 8 on an instruction cache hit
     - ``make test`` (redirect timing in the back-end model)
   * - conditional MPKI
     - within 5 % of the reference model and at most 0.7 times a gshare of equal storage, both
       scored at the design's update timing
     - ``make test`` (branch-heavy programs)
   * - flops outside SRAM macros
     - under 48 Kbit large and 24 Kbit small
     - ``make synth``

The gshare of equal storage has as many two-bit counters as fit, rounded down to a power of two,
in the bits of the design's conditional predictor: the bimodal P and H arrays, every TAGE table's
tags, counters and useful bits, the statistical corrector's four tables and every field of the
loop predictor's entries (239,776 bits large, 80,944 small, so 65,536 and 32,768 counters). It
is indexed by the branch's halfword address XOR the newest history bits, one per conditional
branch. Branch-heavy programs whose branches follow random data are reported but do not carry the
gshare ratio, because no history predicts them.

The reference model follows the committed stream, so it sees no wrong path. Both limits
are scored at the design's update timing, because the design predicts up to 48 blocks ahead of
their commit. A block is predicted from tables that hold the updates of exactly those blocks whose
commit cycle plus a fixed commit-to-table latency L came before the block's allocation cycle. The
allocation cycle is the clock edge at which the block is allocated in the FTQ (S0), and the commit
cycle is the edge at which the commit port commits the block, on either lane. L is 6 cycles, and the model
names it ``CommitToTableLatency``. A block of the model takes the allocation cycle of the FTQ entry
that holds its first instruction and the commit cycle of the entry that holds its last. The gshare
is scored the same way, each branch with the cycles of its own FTQ entry. Only the tables wait. The
global history, the return stack and the program image are those of the committed path before the
block, as the design's checkpoints restore them. An update that the design delays past L, or drops,
therefore counts against the design. For example, a loop branch that misses the BTB keeps
mispredicting in every pass allocated before the first update lands, in the design and in the
model alike.

The model forms its blocks by the block rule from its own predictions. A block ends at the first
CFI that the model predicts taken, at a taken CFI, at the cut or at the packet end, so after a
wrong prediction of its own the next block starts at the correct target, as the back end's
redirect starts the design's. The model also starts a block at every replay, trap return and
fence.i restart that the testbench injects, and never takes a block start from the design. Each
array's reset sweep writes one row per bank per cycle from the first cycle after reset, so it takes
a quarter of the array's rows (256 cycles for the large build's BTB and TAGE tables, 128 for the
small build's TAGE and bimodal arrays). Blocks allocated before the longest sweep ends predict
fall-through in the model, and each array drops the update of every block committed before its own
sweep ends. The timed gshare has the same block and sweep rules. The model leaves out the updates
that bank conflicts hold past L and those that full queues drop, which are the losses that the 5 %
limit bounds.

The testbench takes each block's allocation cycle from a monitor bound to the FTQ's allocation
port, and uses it only to time the models, never as an expected value. A netlist has no such
port, so a gate-level run has no timed figures and checks no MPKI limit. Every row's ``MEASURE``
line also prints the figures with instant update, in which every update lands before the next
block, for comparison only. ``make ref-mpki`` prints the instant-update figures of the reference
model and the gshare for each program and build from its committed trace, without the design. It
also prints the timed figures for each program and build whose MPKI row has run, from the timing
file that the row leaves in its run folder (the allocation and commit cycle of every committed
block, the first cycle after reset and the injected block starts).

The testbench measures every back-end redirect and puts it in one of three classes by the path of
the target's own block. That is the block allocated after the named block ``k``, at ``k + 1``,
with the target as its start PC. A straddling target's block holds only the first half of its
32-bit instruction, whose micro-op comes with the next block, but the class still goes by the
target's block. The classes are tried in this order:

- A redirect has no limit when its first correct micro-op is a fetch fault, when the FTQ was full
  for one of the blocks from ``k + 1`` to the block of that micro-op, or when an ITLB request, an
  instruction-cache miss or a refill of a line of the target instruction came between the
  redirect and that micro-op.
- A redirect is in the micro-op cache class (limit 4) when the first micro-op cache lookup of the
  target's block after the redirect hit.
- Every other redirect is in the instruction-cache class (limit 8).

Block ``k + j`` is allocated in cycle ``j`` at the earliest, and the FTQ was full for it when the
uncommitted blocks up to ``k + j - 1``, counted after the edge that starts cycle ``j``, together
with a block whose commit that edge samples, fill all 48 entries (32 small), because the FTQ frees
a committed entry only in the second cycle after the edge that samples its commit. A later
allocation of the block finds at least as many entries free, so only that cycle is checked.

A target at a 32-bit branch or jump whose first half is the last halfword of its packet is
classed by its own block like any straddling target. The micro-op cache never holds that block,
because a stub line leaves out control-flow instructions (see "Stub lines"), so such a target is
always in the instruction-cache class or has no limit. The same holds for a target at the first
instruction of a fused pair there. The testbench prints these targets on a
line of their own (``straddling target at a branch or jump, limited classes``), and
``penalty_small`` reaches 7 cycles there.

The reference model's loop predictor has the table rules above but no sync state. A confident
entry predicts with the count that the committed stream gives, that is its committed iterations
plus those of every older block, which is what an in-sync entry of the design holds. A prediction
that the design loses to an entry out of sync therefore counts against the design, and LOOP_LOST
says how many there were.

Loops whose blocks average fewer than 7.2 micro-ops cannot reach the delivery target at one block
per cycle, because one block is delivered per cycle. Delivery is measured with a back end that
takes every micro-op offered and commits a block in every cycle that has one to commit, because a
slower commit fills the FTQ and then limits the front end to the back end's rate.

Micro-op cache
--------------

The micro-op cache holds decoded blocks beside the instruction cache, so that a block it serves
skips F2 to F4 and is written to the micro-op queue at the end of F1. Each line holds up to
decode-width micro-ops of one block. A block of up to twice the decode width takes two lines, an
even way and the odd way after it in the same set, and every way of a set is read together in F0,
so one lookup delivers the whole block. A block that needs more than two lines is not installed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - item
     - large
     - small
   * - lines, micro-ops per line
     - 256, 8
     - 128, 4
   * - sets x ways
     - 64 x 4
     - 32 x 4
   * - set index
     - PC bits 10 to 5
     - PC bits 8 to 4
   * - arrays
     - two single-port banks per way, 32 rows each
     - two single-port banks per way, 16 rows each

The set index lies inside the page offset, so the index is the same for the virtual and the
physical address. A line holds the tag, a flag that marks the second line of a block, a flag that
says the block has a second line, the block's end offset, its pre-decode summary, its trailing
first half (valid bit and 16 bits) and the micro-ops without their FTQ index. The tag is the
physical page number, the PC bits between the set index and the page offset, the start halfword,
and whether the block began with a pending first half. Valid bits, and for every line the
instruction-cache way, the set-index bits that the micro-op cache set does not imply, whether its
block takes its first half from the previous 64-byte line and whether it is a stub line (see "Stub
lines"), are flops.

Banks
~~~~~

Each way's array is split into two banks by the low set bit (PC bit 5 in the large build, bit 4 in
the small one), and each bank is a macro set of its own with half the rows. Even sets live in bank
0 and odd sets in bank 1, so consecutive packets alternate between the banks. A lookup reads the
bank of its block's set in every way, and a fill writes the bank of its buffer's set in one way.
Both lines of a two-line block lie in one set and so in one bank. Invalidations (evictions,
fence.i, a short line and a second copy) clear valid-bit flops and use neither bank.

Every bank takes one access per cycle, and the lookup comes first. A fill whose set lies in the
other bank from the lookup of the cycle is written in that same cycle. A fill in the lookup's bank,
whether its set or another one, waits in the fill buffer as described under "Build mode and fill".
For example, in the large build a lookup of the block at 0x8000_0040 (set 2, bank 0) lets the fill
buffer write a line for 0x8000_0060 (set 3, bank 1) beside it, but not one for 0x8000_0080 (set 4,
bank 0). One block is still looked up per cycle.

The wrapper tiles each bank onto the catalogue macro with the least area. A 32-row macro is about
as dense per bit as the 64-row ones, so the large build pays little for the split. The small
build's banks have only 16 rows, and no catalogue macro is shallower than 32 rows, so half of
every small-build macro is unused and the macro area doubles. Areas are those of the macros' LEF
views (fakeram_32x46 is 6.080 by 11.200 µm, fakeram7_64x21 is 5.510 by 11.200 µm). A line is 830
bits wide in the large build and 483 in the small one.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - build
     - one macro set per way
     - two banks per way
   * - large
     - 4 x 40 fakeram7_64x21, 160 macros, 9,873.9 µm²
     - 8 x 19 fakeram_32x46, 152 macros, 10,350.6 µm²
   * - small
     - 4 x 11 fakeram_32x46, 44 macros, 2,996.2 µm²
     - 8 x 11 fakeram_32x46, 88 macros, 5,992.4 µm²

Lookup and hit
~~~~~~~~~~~~~~

F0 reads every way of the block's set beside the ITLB search and the instruction-cache read. F1
compares the stored tags with the ITLB's physical page of the block, its start halfword and the
current pending state. The pending state is the one pre-decode would use for the block: a first
half is pending when the previous block left one and the block starts at the following packet base
with the next FTQ index. A line of a two-line block hits only together with its second line.
A lookup hits when all of the following hold:

- the micro-op cache is enabled (CTRL bit 6),
- the translation of the block succeeded with execute permission,
- a first line in the set has a matching tag, and its second line matches too if it has one
  (when several do, the one in the lowest way is used),
- the line's end offset is at or beyond the end that the pre-decode check gives for the block's
  current prediction (described below), or the block is the target of a back-end redirect.

A back-end redirect target whose line ends before the checked end makes a partial hit. It is
served up to the line's end, and the rest of the block is fetched after it (see "Rest of a block"
below). Any other block misses on a line that is too short. As it leaves F1, that line (with its
second line, if it has one) loses its valid bit, so that the longer line which the block now builds
is the one found next time. The longer line serves every prediction that the short one served.

Two copies of a block can be installed when the block is looked up again before the fill of its
first pass is written, for example in a two-block loop whose first block ends on a branch that
alternates. A lookup that finds more than one first line with the block's tag uses the one in the
lowest way, and the others lose their valid bits with their second lines in the same cycle. The
way mux selects one line, so two copies never mix.

A block that misses the micro-op cache goes down the instruction-cache path as soon as F2 can take
it, and only then may the instruction cache start a miss. A block that hits decides only when the
F2 register is empty, because the pending state of the block settles when the block before it
leaves F2. Until then the block stays in F1 and both caches are read again each cycle. A hit then
waits in F1 until F3 and F4 are empty, the queue has room for twice the decode width and it can
hold one more block for its S2 result. A miss does not wait for the pending state, because the
settled state can only turn it into a hit, and the instruction-cache path delivers the same
micro-ops. Were it to wait, the block after a redirect target would often still be in F1 when S2
reports it, and an override would fetch it again, which costs four cycles of the redirect penalty.

Pre-decode check and pending half
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stored summary lists the first two control-flow instructions from the block's start to its
packet end and whether a third follows. That is everything pre-decode's check reads, so the check
is repeated in F1 on the summary against the block's prediction. It gives the same final end,
direction and target, and a mismatch raises the same pre-decode redirect, registered and sent to
the arbiter one cycle after the hit leaves F1. A third instruction always lies after the second, so
it is in range exactly when the predicted end is neither of the first two.

The history and return-stack checks are repeated too. The conditional branches of the summary up
to the predicted end are compared with the predicted conditional slots, in number and in the
outcome of the last one. When the block is predicted taken, the return-stack action (push, pop, pop
and push, none) of the summary's instruction at the predicted end is compared with the action of
the predicted slot there, so a call predicted as a plain jump, or a return predicted as an indirect
jump, is caught. When only these checks fail, the redirect keeps the predicted end, direction and
next PC, and serves to restore the history and the return stack. When the end matches, every
control-flow instruction up to it is one of the first two, so the summary holds everything that
these checks need. The same checks are made on the last hit against S2's prediction (below).

A hit delivers the micro-ops whose last halfword is at or before the checked end, packed from lane
0 with the second line behind the first. In the same cycle the summary is written to the block's
FTQ entry, and the pending half is set from the line: it is pending after the block when the
checked end is the packet's last halfword, not taken, and the line holds a trailing first half. The
pending state that the hit replaced is kept, and an S2 override that fetches the block again
restores it. An override that keeps the block does not (see below). For example, a block at
0x8000_00c0 that ends in a trailing first half at 0x8000_00de lets the next block at 0x8000_00e0
hit only a line whose tag says it began with a pending half, and its first micro-op then has
offset -1.

Ordering and the S2 result
~~~~~~~~~~~~~~~~~~~~~~~~~~

A block from the micro-op cache never passes an older block. It leaves F1 only when F2, F3 and F4
hold nothing, and the queue receives either the hit or the F4 row in a cycle, never both.

Micro-ops of a block leave the queue only after the block's S2 result. S2 follows allocation by
exactly two cycles and never stalls, and a block reaches F1 no earlier than the cycle after its
allocation, when it is in S1. So only a hit of the block in S1 can arrive before its S2 result, and
that happens when the FTQ bypassed the block to F0 in the cycle it was allocated. The queue keeps
the index of the block allocated in the previous cycle. A hit row of that block, written in a cycle
without a redirect, stays at the tail of the queue and does not enter the head row until S2 reports
it or a redirect names or removes it, which is in the next cycle. A hit row never waits longer. A
block that S2 reported earlier is released at once, however far the predictor has run ahead.

The queue does not compare a hit with the last index that S2 reported. While the oldest block waits
for a refill, the predictor can fill the FTQ, and the last report then lies a whole queue ahead of
the block, where the index wraps around to just before it. For example, with 48 entries, block
``k`` that hits after S2 reported ``k+46`` would look like the block after next, and would wait
for a report that never comes.

A hit row is always written into the queue body, never straight into the head row, even when S2
has already reported the block. Its micro-ops can enter the head row in the cycle after the write
at the earliest. The hit is decided late in F1, and this rule keeps it off the head row refill and
the read pointer. Rows from F4 still go straight into an empty head row.

The micro-op cache keeps the last hit's FTQ index, start PC, summary and the end it was served
with. When S2 overrides a block that waits in the queue and is that last hit, the summary is
checked again against the final prediction and the override's target, exactly as in F1. We call
the final end of this check the S2-checked end. It can differ from S2's predicted end, for example
when S2's end is a BTB slot that holds no control-flow instruction, or when S2 misses a jump that
the summary holds. The override keeps the block (the broadcast's ``keep`` bit), so the FTQ moves on
past it, the served micro-ops are released by the override, and a mismatch against the summary
raises a pre-decode redirect in the next cycle with the S2-checked end, direction and target.

- If the S2-checked end is not past the served end, the queue drops the block's micro-ops after
  it, and the rest of a partial hit is cancelled.
- Otherwise the rest of the block is fetched from the halfword after the served end with the
  S2-checked end, direction and next PC. It replaces the rest of a partial hit.

For example, a target block served to its packet end, whose S2 result predicts a taken branch at
halfword 6, keeps its micro-ops up to halfword 6. A target block at 0x8000_0100 served up to a
branch at halfword 5 that S0 predicted taken, whose S2 result predicts the branch not taken and the
block to run to its packet end, keeps its micro-ops up to halfword 5, and its rest is fetched from
0x8000_010c.

The served end is compared only with the S2-checked end, never with S2's predicted end, so the
drop, the rest and the pre-decode redirect always agree. A block served up to a ``jal`` that ends
at halfword 10, whose S2 result ends at halfword 3 on an aliasing BTB slot, keeps all its
micro-ops, because the S2-checked end is still the ``jal``. The pre-decode redirect then restores
the ``jal`` end. When S2 misses the ``jal`` instead and predicts the packet end, the S2-checked end
is again the ``jal``, so no rest is fetched.

The last hit's S2 result always comes in the cycle after the hit leaves F1, because the hit waits in
the queue only while its block is in S1 (see above). In that cycle the rest of a partial hit is
still in the register in front of F0, or is being taken into F0, where the override drops it. So
the rest has never reached F1 when the override comes, and at most one rest of a block is in flight.

An override that keeps the block never restores the pending half that the hit replaced. The pending
half after the block stays as the hit set it, and it is cleared when the S2-checked end differs
from the served end. For example, a block at 0x8000_00c0 served to its packet end, not taken, with a
trailing first half at 0x8000_00de, whose S2 result adds a conditional slot and keeps the end,
keeps its pending half, so the block at 0x8000_00e0 still decodes the edge instruction.

We keep the served part and fetch the rest, rather than deliver the whole line and cut it at S2's
end in the queue, because that cut would sit on the queue's refill path, which has no time to spare.

Redirect penalty on a hit: the back-end redirect is sampled in cycle 0, the target is in S0 and F0
in cycle 1, its hit is written to the queue at the end of F1 in cycle 2, released by its S2 result
in cycle 3 and on the port in cycle 4. The limit is 4 cycles. A partial hit, and a hit that S2
lengthens, release the served micro-ops in cycle 3 as well, and the rest follows from the
instruction-cache path.

Rest of a block
~~~~~~~~~~~~~~~

The rest of a partial hit or of a lengthened hit is fetched as a second piece of the same FTQ
entry. It starts at the halfword after the served end, which is always the end of an instruction,
and carries the end, direction and next PC that the check of the whole block gave, so a pre-decode
redirect raised by that check leaves it alone. It waits in a register in front of F0 and enters F0
ahead of the FTQ's next block. F0 takes no block from the FTQ in the cycle a partial hit leaves F1,
so the rest is always the next block to enter F0.

The rest is not looked up in the micro-op cache and makes no fill. It goes down the
instruction-cache path, and its micro-ops carry the block's FTQ index and offsets after the served
ones. Its pre-decode in F2 writes no summary and raises no redirect, because the hit's summary
covers the whole block and the check of the whole block has already been made. The back end has
seen only the served micro-ops of the block, so a back-end redirect that names the block while its
rest is in the register in front of F0, F0, F1 or the F2 register removes the rest there. The F2
register drops it in the cycle after a redirect that meets it on its way in from F1. A rest is
live from the cycle it is made until it leaves the F2 register, and only one rest is live at a
time. It is made by a partial hit as the hit leaves F1, or by an override that keeps the last hit,
which comes in the next cycle and then replaces or cancels the rest that the hit made.

Build mode and fill
~~~~~~~~~~~~~~~~~~~

A lookup miss puts fetch in build mode, and a hit ends it. In build mode only a block that starts at
a predicted-taken target or a redirect target is looked up, and the others go down the
instruction-cache path without a lookup, which leaves the banks to the fills. The block that enters
F0 in the cycle a hit leaves F1 is looked up as well, although build mode ends only with that cycle,
so a loop does not send the block after its first hit down the instruction-cache path on every
pass. Every block that goes down the instruction-cache path while the cache is enabled is a fill
candidate, unless it faults or is the rest of a block.

When such a block leaves F2 it leaves a build record with its physical page, start PC, pending
state, checked end, summary, trailing first half and instruction-cache way. Two records cover the
blocks in F3 and F4. The block's rows leave F4 in order, one line each. The first row is the one
whose first micro-op is at the block's first offset (-1 with a pending half, else the start
halfword). A row goes into the one-line fill buffer when the buffer is empty or written in the same
cycle, and otherwise the block's fill is dropped. A block is not installed when it has no
instruction (except a stub, below), more than twice the decode width of instructions, or an edge
instruction whose first half lies in the previous page. A block whose edge instruction starts in the previous 64-byte line
is installed only when the last block that left F2 before it was still a fill candidate there, and
no instruction-cache allocation was reported since. That block's own line holds the first half, so
its fill flag shows that the half was not evicted before it left F2. A hit does not count, because
an override of the hit can restore an older pending half, and a rest of a block counts as a block
that is not a fill candidate. For example, when a block hits at 0x8000_01e0 with a trailing first
half and the block at 0x8000_0200 takes its first half from 0x8000_01fe, the block at 0x8000_0200 is
installed only when the last block that left F2 before it was a fill candidate and no allocation
came after that. When the hit at 0x8000_01e0 was partial and its rest supplied the half, the block
at 0x8000_0200 is not installed. A back-end redirect that names a block, or a squash of it, removes
its record.

Each bank takes one access per cycle (see "Banks"):

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - rank
     - access
   * - 1
     - lookup read of the block entering F0 (also the one that enters as a hit leaves F1), or of
       the block that stays in F1
   * - 2
     - write of the fill buffer, when its set lies in that bank

A block that waits in F1 for its hit to go gives a re-read to the fill buffer when the buffer holds
a line for the block's own bank, and then waits one more cycle before it reads again. It never
gives up two re-reads in a row, and a line for the other bank is written beside the re-read
anyway. Without this, a loop whose blocks share a bank and hit on almost every pass keeps that bank
busy, so the second line of a block in build mode stays in the buffer and the fills of the blocks
after it are dropped. For example, a loop of four blocks at 0x8000_0080, 0x8000_00c0, 0x8000_0100
and 0x8000_0140, all in bank 0 of the large build, would then miss on every fourth block for good.

A single-line block is written into an invalid way of its set, else into a pseudo-random way. The
first line of a two-line block is written into an even way whose pair is invalid, else into a
pseudo-random pair, and both valid bits of the pair are cleared. The second line is written into the
odd way of that pair when its bank is next free, and it sets both valid bits. A second line whose
first was not written, or was cancelled meanwhile, is dropped, and the first stays invalid.

Stub lines
~~~~~~~~~~

A block that starts at halfword H-1 of its packet and holds only the first half of an edge
instruction has no micro-op of its own. Such a block is the target of a redirect or a taken branch
to the edge instruction, and without a line it would take the instruction-cache path, after which
the instruction comes with the next block once the pending half has settled in F2. That misses the
redirect budget by three cycles in the small build and four in the large. So we install such a block, which we call a stub, with the edge
instruction in its line. The line holds one micro-op at offset H-1 with a length of two halfwords,
and no trailing first half. A hit on it delivers the edge instruction with the stub's own FTQ index,
in cycle 4 after a back-end redirect like any other hit.

The build takes the instruction from the next block. A stub that leaves F2 as a fill candidate
leaves a record like any other block. When the first row of the next FTQ block leaves F4 and its
first micro-op is the edge micro-op at offset -1, that micro-op goes into the fill buffer as the
stub's line, with its offset changed to H-1, and the next block's own fill is dropped. Because a
stub has no rows, a third block can leave F2 while the stub and the next block still hold both
records, and that block is not installed. A stub is not installed when its next packet lies in
another page or when an allocation is reported in the cycle it leaves F2.

A stub line holds exactly one 32-bit instruction that is not a control transfer. The edge micro-op
is taken only when its length is two halfwords and it is not a branch, a jump, a fused pair (a
``lui`` or ``auipc`` fused with the instruction after it) or an exception. Otherwise the stub gets
no line and the next block's fill is dropped as well, so a target at the edge instruction takes the
instruction-cache path. A control transfer is left out because the predictors see it at slot offset
0 of the next block, and a back-end redirect for it names that block. A fused pair is left out
because the hit serves only one halfword past the stub's packet and the next block skips only its
first halfword, so the second instruction of the pair would be lost. An exception is left out
because a block that faults is not installed. For example, in the small build a ``lui x7`` at
0x8003_000e that fuses with the ``addi x7`` at 0x8003_0012 leaves the stub of 0x8003_000e without a
line, and the pair is delivered with the block at 0x8003_0010 at offset -1.

After a hit on a stub line, the pending state says that the half is pending and already served. The
next block, when it starts at the following packet base with the next FTQ index, enters F2 and the
micro-op cache lookup with a start one halfword later, at halfword 1 with no pending half, so its
micro-ops begin after the edge instruction. Its own line is built and looked up with that start.
An override that fetches the stub again restores the pending state that the hit replaced, as for
any hit. The queue cuts a kept hit only when the S2-checked end differs from the served end,
because the stub's micro-op ends one halfword past its served end.

For example, in the small build a branch to 0x8000_009e, where a 32-bit ``addi`` spans the packets
at 0x8000_0090 and 0x8000_00a0, hits the stub line of 0x8000_009e. The ``addi`` goes to the queue at
the end of F1 with offset 7, and the block at 0x8000_00a0 is fetched from 0x8000_00a2.

Inclusion and fence.i
~~~~~~~~~~~~~~~~~~~~~

Every instruction-cache allocation reports the set and way it replaces, whether it was made for a
demand miss or for a next-line prefetch. In that cycle every line
whose bytes came from that set and way loses its valid bit, and a record or fill buffer that names
them is cancelled, as is the fill flag of a block in the F2 register. A valid-bit clear and a set
of the same line in one cycle leave it clear.

A line whose block takes its first half from the previous 64-byte line does not keep that line's
way, so it loses its valid bit at an allocation in any way of the previous line's set, and so does
its record or fill buffer. For example, the line of a block at 0x8000_0200 whose first instruction
starts at 0x8000_01fe goes with every allocation in the set of 0x8000_01c0. Such an allocation is
rare in a loop that runs from the micro-op cache, and the flops of a second way per line are saved.

A stub line draws bytes from its own packet and from the next one. It keeps the way of its own line
like any other line. When its packet is the last of a 64-byte line, the second half lies in the
next line, and the stub line (or its record or fill buffer) goes with every allocation in that
line's set. A flop per line marks stub lines. For example, the stub line of 0x8000_01fe goes with
every allocation in the set of 0x8000_0200.

fence.i clears every valid bit of the micro-op cache together with the instruction cache, cancels
the fill buffer, every record and the fill flag in F2, and from the pulse to the next back-end
redirect no record is made and nothing is written. Clearing CTRL bit 6 stops lookups from hitting
and fills from being made or written.

Delivery limit
~~~~~~~~~~~~~~

One block is looked up per cycle and a hit delivers at most the block, so loops whose blocks
average fewer than 7.2 micro-ops (3.6 in the small build) cannot reach 90 % of the decode width. A
loop of full-size instructions with a taken branch every eight instructions reaches it only when
none of its blocks is shorter.

Performance events
~~~~~~~~~~~~~~~~~~

UOPC_HIT counts blocks that leave F1 as hits. UOPC_MISS counts blocks that were looked up and leave
F1 down the instruction-cache path. Blocks that build mode does not look up count in neither.

Control
~~~~~~~

The micro-op cache is enabled by CTRL bit 6, which is set after reset like every other enable.
With the bit clear no lookup hits and no line is filled. Lines already in the cache keep their
valid bits and are still checked against evictions, so setting the bit again needs no flush.
