# Branches in the middle of their packets whose directions flip in phases, so that blocks held in
# the micro-op cache are predicted to end early after being filled to the packet end, and the
# other way round
  .option rvc
  .option norelax
  .text
  .globl main
main:
  li s1, 2048
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  j loop

  .balign 32
loop:
  # Phases of 32 passes
  srli t0, s1, 5
  andi t0, t0, 1
  bnez t0, skip_long
  c.addi a0, 1
  c.addi a0, 1
  c.addi a0, 1
  c.addi a0, 1
  c.addi a0, 1
  c.addi a0, 1
  c.addi a0, 1
  c.addi a0, 1
  c.addi a0, 1
  c.addi a0, 1
  c.addi a1, 1
  .balign 32
skip_long:
  # Phases of 4 passes
  srli t0, s1, 2
  andi t0, t0, 1
  beqz t0, skip_short
  c.addi a2, 1
  c.addi a2, 1
  c.addi a2, 1
  c.addi a2, 1
  c.addi a2, 1
  c.addi a2, 1
  c.addi a2, 1
  c.addi a2, 1
  c.addi a2, 1
  c.addi a3, 1
  .balign 32
skip_short:
  c.addi s1, -1
  c.bnez s1, loop

  # Half of the passes run each fall-through
  li t0, 10240
  bne a0, t0, fail
  li t0, 1024
  bne a1, t0, fail
  li t0, 9216
  bne a2, t0, fail
  li t0, 1024
  bne a3, t0, fail
  li a0, 0
  ret
fail:
  li a0, 1
  ret
