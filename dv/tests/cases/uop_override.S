# Mispredicted branches whose targets end in jumps that the micro-BTB has lost, so that S2
# overrides the target block right after the redirect. Forty more jumps in the loop keep the
# micro-BTB thrashing.
  .option norvc
  .option norelax
  .text
  .globl main
main:
  li s1, 1500
  li s2, 0x2545
  li a1, 0
  li a2, 0
  li a3, 0
  j loop

  .balign 64
loop:
  # Galois LFSR of 16 bits; its low bit picks the path
  andi t0, s2, 1
  srli s2, s2, 1
  beqz t0, 1f
  li t1, 0xb400
  xor s2, s2, t1
1:
  bnez t0, taken_target
  addi a1, a1, 1
  j chain_0
taken_target:
  addi a2, a2, 1
  j chain_0

  .balign 32
chain_0:
  .rept 40
  addi a3, a3, 1
  j . + 28
  .balign 32
  .endr

  .balign 32
  addi s1, s1, -1
  bnez s1, loop

  li t0, 1500
  add t1, a1, a2
  sub a0, t1, t0
  snez a0, a0
  ret
