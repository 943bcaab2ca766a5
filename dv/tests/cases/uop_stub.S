# A random branch whose taken target is a 32-bit instruction in the last halfword of a 32-byte
# packet, so that the block at the target holds only its first half in both builds. The back end
# redirects to that target in about a quarter of the passes, and the micro-op cache must serve it.
  .option norvc
  .option norelax
  .text
  .globl main
main:
  li s1, 3000
  li s2, 0x2545
  li a1, 0
  li a2, 0
  li a4, 0
  j loop

  .balign 64
loop:
  andi t0, s2, 1
  srli s2, s2, 1
  beqz t0, 1f
  li t1, 0xb400
  xor s2, s2, t1
1:
  bnez t0, target
  addi a1, a1, 1
  addi a4, a4, 1
  j join

  # Fifteen compressed no-ops put the target at byte 30 of its packet
  .balign 32
  .option rvc
  .rept 15
  c.nop
  .endr
  .option norvc
target:
  addi a2, a2, 1
  addi a4, a4, 1
  j join

  .balign 32
join:
  addi s1, s1, -1
  bnez s1, loop

  # Every pass counts once on its path and once in total
  li t0, 3000
  add t1, a1, a2
  sub t1, t1, t0
  sub t3, a4, t0
  or a0, t1, t3
  snez a0, a0
  ret
