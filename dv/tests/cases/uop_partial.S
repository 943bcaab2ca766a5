# A random branch sends the back end to one of two targets at packet bases. Each target holds two
# conditional branches, at halfwords 4 and 8, so its micro-op cache lines end at either branch or at
# the packet end. The first target's branches follow the pass count (alternating, and two passes
# in four), the second's follow the random bits. The micro-BTB's counters trail these outcomes
# while TAGE and the BTB give S2 another end, so targets make partial hits and full hits that S2
# then shortens or lengthens. Every instruction after the second branch is an add, so a rest that
# is delivered after a taken branch, or twice, breaks the stream.
  .option norvc
  .option norelax
  .text
  .globl main
main:
  li s1, 3000
  li s2, 0x2545
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  j loop

  # The random branch is the last word of the packet
  .balign 64
loop:
  andi t0, s2, 1
  srli s2, s2, 1
  beqz t0, 1f
  li t1, 0xb400
  xor s2, s2, t1
1:
  andi t3, s2, 4
  bnez t0, path_taken

path_fall:
  andi t4, s2, 8
  addi a1, a1, 1
  bnez t3, fall_first
  addi a2, a2, 1
  bnez t4, fall_second
  addi a3, a3, 1
  addi a3, a3, 2
  addi a3, a3, 3
  j join

  .balign 32
path_taken:
  andi t2, s1, 1
  andi t4, s1, 2
  bnez t2, taken_first
  addi a2, a2, 2
  bnez t4, taken_second
  addi a3, a3, 4
  addi a3, a3, 5
  addi a3, a3, 6
  j join

  .balign 32
fall_first:
  addi a4, a4, 1
  j join
  .balign 32
fall_second:
  addi a4, a4, 2
  j join
  .balign 32
taken_first:
  addi a4, a4, 3
  j join
  .balign 32
taken_second:
  addi a4, a4, 4
  j join

  .balign 32
join:
  addi a5, a5, 1
  addi s1, s1, -1
  bnez s1, loop

  # Every pass goes through the join once
  li t0, 3000
  sub t1, a5, t0
  snez a0, t1
  ret
