# Two-block loop whose first block is a taken target with a branch at halfword 4 that alternates,
# so the block is built once ending at the branch and once ending at its packet end. Each round
# starts with fence.i, so that the first passes after the refill are looked up and built together
# and both lengths are filled into the cold set before either is found.
  .option norvc
  .option norelax
  .text
  .globl main
main:
  li s3, 150
  li t2, 0
  li a1, 0
  li a2, 0
  li a5, 0
  li a6, 0

round:
  fence.i
  li s1, 24
  j loop_a

  .balign 64
loop_a:
  xori t2, t2, 1
  addi a1, a1, 1
  beqz t2, loop_b
  addi a2, a2, 1
  addi a2, a2, 2
  addi a2, a2, 3
  addi a2, a2, 4
  addi a2, a2, 5
loop_b:
  addi a5, a5, 1
  addi s1, s1, -1
  bnez s1, loop_a
  addi a6, a6, 1
  addi s3, s3, -1
  bnez s3, round

  # 24 passes in each of 150 rounds, half of them through the adds of 15
  li t0, 3600
  sub t1, a1, t0
  sub t3, a5, t0
  li t0, 1800 * 15
  sub t4, a2, t0
  or a0, t1, t3
  or a0, a0, t4
  snez a0, a0
  ret
