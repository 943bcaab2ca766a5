# A loop of four packets, each with a compressed branch in its last halfword and another in the
# middle, all taken only in the first passes. In the steady loop every block is predicted not taken
# with a branch slot at its end, and is served from the micro-op cache.
  .option norelax
  .text
  .globl main
main:
  li s1, 2500
  li a0, 3
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0
  j loop

  .balign 64
loop:
  .irp part, 0, 1, 2, 3
  .option push
  .option norvc
  addi a1, a1, 1
  addi a2, a2, 2
  add a3, a3, a1
  .option pop
  c.addi a4, 1
  c.bnez a0, warm_\part\()_low
back_\part\()_low:
  .option push
  .option norvc
  addi a1, a1, 1
  xor a2, a2, a1
  add a3, a3, a2
  .option pop
  c.addi a4, 1
  c.bnez a0, warm_\part\()_high
back_\part\()_high:
  .endr

  .option push
  .option norvc
  beqz a0, 1f
  addi a0, a0, -1
1:
  addi s1, s1, -1
  bnez s1, loop

  # Eight end branches per pass, taken in the first three passes
  li t0, 24
  sub a0, a4, t0
  li t0, 20000
  sub a0, a0, t0
  snez a0, a0
  ret

  .irp part, 0, 1, 2, 3
warm_\part\()_low:
  addi a4, a4, 1
  j back_\part\()_low
warm_\part\()_high:
  addi a4, a4, 1
  j back_\part\()_high
  .endr
  .option pop
