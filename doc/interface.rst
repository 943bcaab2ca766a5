Squall-IFU interface
====================

This document gives everything that is seen at the ports of ``sq_ifu`` and in its registers, with
the timing and the outcome wherever two requests meet on one resource. The package ``sq_pkg``
holds every type named here. ``sq_ifu_large`` and ``sq_ifu_small`` fix the configuration and the
bus types and have the same ports.

All signals are sampled at the rising edge of ``clk_i``. ``rst_ni`` is asserted asynchronously and
must be released synchronously to ``clk_i`` by the system.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 18 52

   * - port
     - dir
     - type
     - meaning
   * - ``clk_i``
     - in
     - logic
     - the only clock
   * - ``rst_ni``
     - in
     - logic
     - active-low reset
   * - ``boot_pc_i``
     - in
     - ``sq_vaddr_t``
     - first fetch address after reset, sampled in the first cycle after reset ends
   * - ``uop_valid_o``
     - out
     - logic [W-1:0]
     - valid micro-op lanes, packed from lane 0 (W = decode width, 8 or 4)
   * - ``uop_o``
     - out
     - ``sq_uop_t`` [W-1:0]
     - micro-ops in program order, lane 0 oldest
   * - ``uop_ready_i``
     - in
     - logic
     - the back end takes every valid lane in this cycle
   * - ``redirect_valid_i``
     - in
     - logic
     - back-end redirect
   * - ``redirect_i``
     - in
     - ``sq_be_redirect_t``
     - kind, FTQ index, halfword offset, taken, target
   * - ``commit_valid_i``
     - in
     - logic [C-1:0]
     - bit 0 commits the oldest uncommitted block, bit 1 the block after it in the same cycle
       (C = ``CommitWidth``, 2)
   * - ``commit_idx_i``
     - in
     - ``sq_ftq_idx_t``
     - FTQ index of the oldest uncommitted block
   * - ``pc_rd_idx_i``
     - in
     - ``sq_ftq_idx_t`` [C-1:0]
     - FTQ PC read index of each lane
   * - ``pc_rd_start_o``
     - out
     - ``sq_vaddr_t`` [C-1:0]
     - start PC of the block read on each lane, one cycle after its index
   * - ``pc_rd_next_o``
     - out
     - ``sq_vaddr_t`` [C-1:0]
     - predicted next PC of that block, one cycle after its index
   * - ``fence_i_i``
     - in
     - logic
     - fence.i pulse
   * - ``sfence_vma_i``
     - in
     - logic
     - sfence.vma pulse
   * - ``priv_i``
     - in
     - ``sq_priv_e``
     - current privilege (U, S, M)
   * - ``satp_mode_i``
     - in
     - ``sq_satp_mode_e``
     - Bare, Sv39 or Sv48
   * - ``asid_i``
     - in
     - ``sq_asid_t``
     - current address-space identifier
   * - ``tlb_req_valid_o``, ``tlb_req_o``, ``tlb_req_ready_i``
     - out/out/in
     - ``tlb_req_t``
     - request to the shared TLB: ``vpn``, ``asid``, ``mode``, ``priv``
   * - ``tlb_rsp_valid_i``, ``tlb_rsp_i``
     - in
     - ``tlb_rsp_t``
     - response: ``ppn``, ``size``, ``x``, ``u``, ``g``, ``pmp_x``, ``page_fault``, ``access_fault``
   * - ``axi_ar_valid_o``, ``axi_ar_o``, ``axi_ar_ready_i``
     - out/out/in
     - ``axi_ar_t``
     - AXI4 read address channel
   * - ``axi_r_valid_i``, ``axi_r_i``, ``axi_r_ready_o``
     - in/in/out
     - ``axi_r_t``
     - AXI4 read data channel, 256 bits (128 in the small build)
   * - ``reg_req_valid_i``, ``reg_req_i``
     - in
     - ``reg_req_t``
     - register request: ``write``, ``addr``, ``wdata``
   * - ``reg_rsp_valid_o``, ``reg_rsp_o``
     - out
     - ``reg_rsp_t``
     - register response: ``rdata``, ``error``

Blocks, offsets and micro-op identity
-------------------------------------

A fetch packet is the aligned 32-byte window (16 bytes in the small build) that holds a PC. A
block starts at its start PC and ends at the end of its packet, at the last halfword of its first
predicted-taken control-flow instruction, or after its second branch when a third control-flow
instruction follows it in the packet. A block never crosses a packet.

Every micro-op carries the FTQ index of its block and a signed halfword offset from the block's
packet base. The back end rebuilds the PC of a micro-op as the block's start PC with the low
packet bits cleared, plus twice the offset. The start PC comes from the FTQ PC read port.

A 32-bit instruction whose first half is the last halfword of one packet and whose second half is
the first halfword of the next packet belongs to the later block, at offset -1. For example, with
32-byte packets, an instruction at 0x8000_001e is delivered in the block whose packet base is
0x8000_0020, with offset -1.

Micro-op port
-------------

A transfer takes place in a cycle where ``uop_ready_i`` is high and at least one lane is valid. The
back end then takes every valid lane. Lanes are packed from lane 0 and are in program order. The
offered micro-ops stay unchanged while ``uop_ready_i`` is low, except that a redirect in that cycle
may remove lanes that it squashes.

Micro-op fields (``sq_uop_t``):

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - field
     - meaning
   * - ``ftq_idx``
     - FTQ index of the block
   * - ``offset``
     - halfword offset of the first halfword, -1 for an edge instruction
   * - ``len_hw``
     - halfwords covered: 1 for a compressed instruction, 2 for a 32-bit one, the sum for a fused pair
   * - ``cls``
     - micro-op class (``sq_uop_class_e``)
   * - ``insn``
     - the instruction in its 32-bit form (compressed instructions expanded as the RISC-V C
       extension defines), the first instruction of a fused pair, or the raw bits of an illegal
       instruction (16 bits zero-extended when compressed)
   * - ``imm``
     - sign-extended immediate of the instruction's format, the combined value of a fused pair, or,
       for a fetch fault, the byte distance from the PC to the faulting address (0 or 2). Shifts by
       an immediate carry the shift amount. csrrwi, csrrsi and csrrci carry the zero-extended
       5-bit zimm, and the register forms 0.
   * - ``rd_valid``, ``rd_fp``
     - the instruction writes rd (never integer x0), and whether it is an FP register
   * - ``rs1_valid``, ``rs1_fp``, ``rs2_valid``, ``rs2_fp``, ``rs3_valid``
     - the format reads that source, and whether it is an FP register
   * - ``exc``
     - none, instruction page fault, instruction access fault, or illegal instruction

Two pairs are fused into one micro-op when they sit in adjacent lanes of one decode row and the
second reads and writes the first's destination, which is not x0: ``lui rd`` with ``addi rd, rd``
gives ``FusedLi`` with ``imm`` equal to the full 32-bit value, and ``auipc rd`` with ``jalr rd, rd``
gives ``FusedCall`` with ``imm`` equal to the byte offset of the target from the auipc. A pair whose
combined value does not fit a signed 32-bit immediate (lui or auipc of 0x80000 with a negative low
part) is not fused, because the micro-op's immediate could not hold it.

A block is decoded in rows of W instructions from its first instruction, and the rest of a block
that the micro-op cache served in part starts a new row at the halfword after the served end. A pair
split by a row edge is delivered as two micro-ops. For example, when the rest of a large-build block
starts at 0x0ff0e086 with seven instructions before a ``lui x15`` at 0x0ff0e096, the lui is in lane
7 and the ``addi x15, x15, 47`` after it in lane 0 of the next row, so both come out as Alu
micro-ops.

Micro-op classes:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - instructions
     - micro-op class
   * - lui, auipc, register-immediate and register-register integer operations without M
     - Alu
   * - mul, mulh, mulhsu, mulhu, mulw
     - Mul
   * - div, divu, rem, remu and their word forms
     - Div
   * - conditional branches; jal; jalr
     - Branch; Jal; Jalr
   * - integer loads; integer stores
     - Load; Store
   * - lr, sc and every amo, word and doubleword
     - Amo
   * - fence; fence.i
     - Fence; FenceI
   * - csrrw, csrrs, csrrc and their immediate forms
     - Csr
   * - ecall, ebreak, sret, mret, wfi, sfence.vma
     - System
   * - flw, fld; fsw, fsd
     - FpLoad; FpStore
   * - fmadd, fmsub, fnmsub, fnmadd
     - FpFma
   * - every other F and D instruction
     - Fp
   * - fused lui and addi; fused auipc and jalr
     - FusedLi; FusedCall
   * - illegal instruction, fetch fault
     - Exception

The immediate is 0 for fence, fence.i, system and atomic instructions and for floating-point
instructions other than flw, fld, fsw and fsd, which carry their address offset. Fence and fence.i
set no register valid bits.


Redirect port
-------------

A redirect is taken in every cycle in which ``redirect_valid_i`` is high. It names a micro-op that
was delivered and is not yet committed, by its FTQ index ``k`` and offset ``o``. Every block
younger than ``k`` is squashed. The target enters the prediction and fetch pipelines in the next
cycle as a new block with index ``k + 1`` (modulo the FTQ size).

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - kind
     - effect on block ``k``
   * - Mispredict
     - the micro-op at ``o`` executed and ends the block with outcome ``taken`` and the given target;
       micro-ops of ``k`` after ``o`` are squashed
   * - Restart
     - as a not-taken mispredict, without predictor training; used after fence.i and by the back end
       to resume after a trap handler
   * - Replay
     - the micro-op at ``o`` and everything after it are squashed; the block is truncated before
       ``o``, and fetch restarts at ``target``
   * - Trap
     - as Replay, with ``target`` the trap vector; interrupts use it too

The back end never names a micro-op that was not delivered, nor one that an earlier redirect
squashed. An interrupt with nothing delivered
waits for the next micro-op. A truncated block stays in the FTQ and must be committed like any
other block, even when it ends up empty.

A back-end redirect in the same cycle as an internal redirect (pre-decode or prediction override)
always wins, and the internal one is dropped. A redirect in the same cycle as a micro-op transfer
squashes the transferred micro-ops that it names as younger. A redirect does not cancel a refill
that is in flight on AXI, and the refilled line is still installed unless fence.i intervened.

Commit port and FTQ PC read
---------------------------

The back end commits blocks in FTQ order, up to two per cycle. ``commit_idx_i`` is always the
oldest uncommitted index. Bit 0 of ``commit_valid_i`` commits that block, and bit 1 commits the
block after it (``commit_idx_i + 1``, modulo the FTQ size) in the same cycle. Bit 1 may be set only
together with bit 0, and only when that next block has been delivered too. Every allocated block is
committed exactly once or squashed exactly once. Commits never wait.

For example, with blocks 46 and 47 delivered in the large build, ``commit_valid_i`` = 0b11 and
``commit_idx_i`` = 46 commit both, and the oldest uncommitted index in the next cycle is 0.

The PC read port has two lanes, which work alike and independently. On each lane,
``pc_rd_start_o`` and ``pc_rd_next_o`` give, one cycle after that lane's ``pc_rd_idx_i`` is
sampled, the block's start PC and its predicted next PC. For the youngest block in the FTQ the
predicted next PC is the PC of the block that the predictor will allocate next. An index that is
not allocated returns an unspecified value. The two lanes may name any two blocks, in either
order, or the same block, and both then return the same values.

A commit does not free the block's entry. The entry stays allocated until the FTQ has read the
block's metadata for its predictor update, which happens in commit order and for one block per
cycle, so a block committed at the edge that samples its index, on either commit lane, is returned
in full. The entry is freed one edge after the commit at the earliest, and the allocation that
reuses it writes the start PC one edge after that. A block whose entry is freed at the edge that
samples its index therefore still returns its own start PC, and as its next PC the start PC of the
block after it, or the S0 PC when no block follows. An index sampled after its entry was freed is
not allocated, and its result is unspecified.

Fences and context
------------------

``fence_i_i`` clears the instruction cache (and, once it exists, the micro-op cache) and discards
the data of every refill in flight. From the pulse to the next back-end redirect, no refill is
installed. The back end ends fence.i with a Restart redirect that names the fence.i micro-op and
targets its successor. Any other back-end redirect also ends the stop.

``sfence_vma_i`` flushes the whole ITLB. A TLB request that is outstanding when it pulses, or when
``priv_i``, ``satp_mode_i`` or ``asid_i`` change, is stale. Its response is dropped and the request
is sent again. The effective translation is Bare in machine mode and when ``satp_mode_i`` is Bare.
ITLB entries are tagged with the effective mode and with whether they were filled in machine mode,
and hit only in the same context.

Shared-TLB port
---------------

The request is a valid/ready handshake and is held stable until accepted. At most one request is
outstanding. Each request gets exactly one response, in order, which is always accepted. The
response gives the leaf translation: physical page number, page size (4 KiB, 2 MiB, 1 GiB, 512 GiB),
the PTE's execute, user and global bits, the PMP execute permission, and the page-fault and
access-fault outcome of the walk. For a superpage the ppn bits below the page size are ignored.
In Bare mode the shared TLB answers with the identity mapping and
the PMP result. A fetch is permitted when ``x`` and ``pmp_x`` are set, and in user mode ``u`` is
set, in supervisor mode ``u`` is clear. A missing execute or user permission gives an instruction
page fault and a missing PMP permission an instruction access fault.

A PC is non-canonical in Sv39 when bits 47 to 39 differ from bit 38. Such a fetch faults with an
instruction page fault and makes no request.

AXI4 read master
----------------

Every read is one cache line of 64 bytes: ``len`` is 1 (3 in the small build), ``size`` is the
full data width, ``burst`` is INCR from the line base, ``cache`` is 0b1111 (write-back, read and
write allocate) and ``prot`` is 0b100 (instruction, secure, unprivileged). IDs 0 to 3 are used, one per MSHR, so at most four reads are outstanding. A read is
either a demand miss or a next-line prefetch, and both look the same on the bus. A prefetch never
takes the last free ID, so a demand miss always finds one while fewer than three reads are
outstanding. Responses with
different IDs may come in any order. ``axi_r_ready_o`` may be low when the data array is busy, it
is low in the two cycles after a back-end redirect, when the redirect target and the block after it
are read, and it is low while the block in F1 waits for F2, so a refill stays outstanding for as
long as the back end takes no micro-ops. A
response other than OKAY on any beat installs nothing, and a fetch that waits on that line gets an
instruction access fault.

Registers
---------

A register request is taken in every cycle in which ``reg_req_valid_i`` is high, and answered in
the next cycle by ``reg_rsp_valid_o`` with ``rdata`` and ``error``. ``error`` is set for an
unmapped or misaligned address and for a write to a read-only register; such a request changes
nothing and reads 0. The C header ``sw/sq_ifu_regs.h`` lists the same offsets.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - offset
     - name
     - access
     - contents
   * - 0x000
     - ID
     - RO
     - [63:32] 0x53514946, [31:16] version 1, [15:8] fetch bytes, [7:0] decode width
   * - 0x008
     - CTRL
     - RW
     - enables, all 1 after reset: bit 0 micro-BTB, bit 1 BTB, bit 2 bimodal, bit 3 TAGE, bit 4
       return stack, bit 5 indirect predictor, bit 6 micro-op cache, bit 7 next-line prefetch,
       bit 8 statistical corrector, bit 9 loop predictor; other bits read 0
   * - 0x010
     - PERF_CTRL
     - RW
     - bit 0 clear (writing 1 zeroes every counter, reads 0), bit 1 freeze
   * - 0x100
     - BLOCKS
     - RO
     - blocks allocated in the FTQ
   * - 0x108
     - REDIR_BACKEND
     - RO
     - back-end redirects
   * - 0x110
     - REDIR_PREDECODE
     - RO
     - pre-decode redirects
   * - 0x118
     - REDIR_OVERRIDE
     - RO
     - prediction overrides
   * - 0x120
     - UOPC_HIT
     - RO
     - micro-op cache hits
   * - 0x128
     - UOPC_MISS
     - RO
     - micro-op cache misses
   * - 0x130
     - ICACHE_MISS
     - RO
     - instruction-cache demand misses
   * - 0x138
     - ITLB_MISS
     - RO
     - ITLB misses
   * - 0x140
     - UPDATE_DROP
     - RO
     - predictor updates dropped at a full queue
   * - 0x148
     - UOPS
     - RO
     - micro-ops delivered
   * - 0x150
     - CYCLES
     - RO
     - cycles since reset or the last clear
   * - 0x158
     - SC_INVERT_RIGHT
     - RO
     - committed conditional branches whose direction the statistical corrector inverted, rightly
   * - 0x160
     - SC_INVERT_WRONG
     - RO
     - committed conditional branches whose direction the statistical corrector inverted, wrongly
   * - 0x168
     - LOOP_RIGHT
     - RO
     - committed conditional branches predicted by the loop predictor, rightly
   * - 0x170
     - LOOP_WRONG
     - RO
     - committed conditional branches predicted by the loop predictor, wrongly
   * - 0x178
     - LOOP_DESYNC
     - RO
     - loop entries that left sync at a redirect
   * - 0x180
     - LOOP_LOST
     - RO
     - committed conditional branches bound to a confident loop entry that was out of sync when
       the block was predicted

A table predictor whose enable bit is 0 makes no prediction reads and reports no hit, and goes on
taking its commit updates, so it is trained when it is enabled again. The loop predictor is the
exception, because its entries are in flops and hold speculative counts. Without the BTB or the micro-BTB the
blocks run to their packet ends. Without the bimodal arrays the base direction is not taken.
Without TAGE every conditional direction comes from the base. Without the return stack a return
takes the BTB's target, and the stack goes on being pushed, popped and restored. Without the
indirect predictor an indirect jump takes the BTB's target. Without the statistical corrector
TAGE's direction is never inverted. The loop predictor's enable stops its predictions only. Its lookups still
match and bind entries and record their hits in the block's metadata, and its entries go on
advancing, recovering, training and allocating, so LOOP_DESYNC and LOOP_LOST go on counting while
LOOP_RIGHT and LOOP_WRONG stay still. A disabled micro-op cache hits on no
lookup and fills nothing, and disabled prefetch makes no request. A change of an enable bit takes
effect for the blocks that S0 or F0 takes after the write.

Counters are 48 bits wide, read zero-extended and wrap. A write to PERF_CTRL with the clear bit
and an event in the same cycle leaves the counter at 0.

Reset
-----

While ``rst_ni`` is low, no port takes or offers a transfer: ``axi_ar_valid_o``,
``axi_r_ready_o``, ``tlb_req_valid_o``, ``uop_valid_o`` and ``reg_rsp_valid_o`` are low, and
requests on the input ports are ignored. The outside devices share the reset, so an AXI response or
TLB response for a request made before reset must not arrive after it. In the first cycle after
reset ends, ``boot_pc_i`` is sampled and a register request is taken. The block at the boot PC
is allocated with FTQ index 0 in the second cycle, and fetch takes it in the same cycle. The
predictor arrays are cleared by a sweep after reset, and the front end predicts fall-through
until the sweep ends.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - back-end redirect with a pre-decode redirect or override in the same cycle
     - the back-end redirect wins; the others are dropped
   * - pre-decode redirect and override in the same cycle
     - the pre-decode redirect wins, also when both name the same block
   * - redirect and a refill in flight
     - the refill completes and installs its line; a squashed fetch stops waiting for it
   * - fence.i and a refill in flight
     - the refill is drained and its data discarded; no later miss waits on it
   * - fence.i and a back-end redirect in the same cycle
     - the redirect ends the stop, and refills in flight are still discarded
   * - clear and set of one I-cache valid bit in the same cycle
     - the clear wins
   * - sfence.vma or a context change and an outstanding TLB request
     - the response is dropped and the request is sent again
   * - commit and redirect in the same cycle
     - both take effect; the redirect must name a block younger than every block committed in
       that cycle, so with two commits it names neither of them
   * - commit and PC read of the same block
     - the read returns the block's values, on either lane, whether the block is committed or
       its entry freed in the cycle the index is sampled
   * - predictor update and prediction read of the same SRAM bank
     - the prediction read goes first; the update waits for a free cycle of its bank, and after
       eight cycles holds S0 for one cycle, in which no prediction read is made. S0 does not hold
       in the cycle after a redirect, nor in the second cycle after a back-end redirect, and an
       aged update on a bank that these cycles read waits for the next cycle without a read of its
       bank, which comes at most two cycles later
   * - demand miss on a line whose prefetch is in flight
     - no second read; the miss waits on the prefetch and takes its data, or its access fault
   * - demand miss and prefetch wanting an MSHR in the same cycle
     - the demand miss takes it; the prefetch checks its line again before it retries
   * - fence.i and a prefetch waiting for its check or its MSHR
     - the prefetch is dropped and makes no request
   * - update arriving at a full update queue
     - the update is dropped and counted in UPDATE_DROP
   * - register clear and a counted event in the same cycle
     - the counter reads 0
