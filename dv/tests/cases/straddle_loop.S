# Eight chunks 128 bytes apart, each a one-block loop of six passes followed by a random branch.
# The one-block loops make the predictor read one bimodal and BTB bank in consecutive cycles, so
# the commit updates of that bank wait until they have aged. Both targets of every random branch
# are 32-bit conditional branches at byte 30 of a 32-byte packet, which straddle a packet end in
# both builds. A branch is never held in a stub line, so every target goes down the
# instruction-cache path, and its first micro-op comes with the block after the target's own.
  .option norvc
  .option norelax
  .text
  .globl main

  .equ PASSES, 400
  .equ SPIN, 6

main:
  li s1, PASSES
  li s2, 0x2545
  li s3, 0xb400
  li t2, SPIN
  li a1, 0
  li a2, 0
  j chunk0

  # Galois LFSR of 16 bits, stepped without a branch; its low bit picks the path
  .macro chunk this, next
  .balign 128
\this:
  addi t2, t2, -1
  bnez t2, \this
  andi t0, s2, 1
  srli s2, s2, 1
  neg t1, t0
  and t1, t1, s3
  .option push
  .option rvc
  c.nop
  .option pop
  bnez t0, 1f
  bltz s1, fail
  xor s2, s2, t1
  addi a1, a1, 1
  li t2, SPIN
  j \next

  .balign 64
  .option push
  .option rvc
  .rept 15
  c.nop
  .endr
  .option pop
1:
  bltz s1, fail
  xor s2, s2, t1
  addi a2, a2, 1
  li t2, SPIN
  j \next
  .endm

  chunk chunk0, chunk1
  chunk chunk1, chunk2
  chunk chunk2, chunk3
  chunk chunk3, chunk4
  chunk chunk4, chunk5
  chunk chunk5, chunk6
  chunk chunk6, chunk7
  chunk chunk7, pass_end

  .balign 128
pass_end:
  addi s1, s1, -1
  bnez s1, chunk0

  # Every chunk took one of its two targets
  li t0, 8 * PASSES
  add t1, a1, a2
  sub a0, t1, t0
  snez a0, a0
  ret

fail:
  li a0, 1
  ret
