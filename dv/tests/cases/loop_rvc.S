# Tight loop of compressed instructions, sixteen to a 32-byte packet
  .option rvc
  .option norelax
  .text
  .globl main
main:
  li s1, 1500
  li s0, 0
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 1
  li a4, 0
  li a5, 0
  .balign 32
loop:
  .rept 3
  c.addi a0, 1
  c.addi a1, 2
  c.add a2, a0
  c.slli a3, 1
  c.mv a4, a2
  c.xor a5, a4
  c.addi s0, 3
  c.srli a3, 1
  c.add a4, a1
  c.and a5, a3
  c.or a5, a0
  c.sub a4, a0
  c.addi a1, -1
  c.mv a2, a1
  c.add a2, s0
  c.addi a0, 1
  .endr
  c.addi a0, 1
  c.addi a1, 2
  c.add a2, a0
  c.slli a3, 1
  c.srli a3, 1
  c.addi s0, 3
  c.add a4, a1
  c.sub a4, a0
  c.addi a1, -1
  c.addi a0, 1
  c.mv a2, a1
  c.add a2, s0
  c.or a5, a0
  c.addi s1, -1
  c.bnez s1, loop

  # a0 counts 8 per pass
  li t0, 1500 * 8
  sub a0, a0, t0
  snez a0, a0
  ret
