# Loop of one block that branches back to its own start, entered from cold
  .option norvc
  .option norelax
  .text
  .globl main
main:
  li s1, 4000
  li a0, 0
  li a1, 0
  .balign 32
loop:
  addi a0, a0, 1
  add a1, a1, a0
  addi s1, s1, -1
  bnez s1, loop

  # a0 counts one per pass
  li t0, 4000
  sub a0, a0, t0
  snez a0, a0
  ret
