# Loop of full-size instructions only, eight to a 32-byte packet
  .option norvc
  .option norelax
  .text
  .globl main
main:
  li s1, 3000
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
  addi a0, a0, 1
  addi a1, a1, 2
  add a2, a2, a0
  slli a3, a3, 1
  xor a5, a5, a4
  addi s0, s0, 3
  srli a3, a3, 1
  add a4, a4, a1
  .endr
  addi a0, a0, 1
  addi a1, a1, -1
  or a5, a5, a0
  sub a4, a4, a0
  add a2, a2, s0
  addi s1, s1, -1
  bnez s1, loop

  # a0 counts 4 per pass
  li t0, 3000 * 4
  sub a0, a0, t0
  snez a0, a0
  ret
