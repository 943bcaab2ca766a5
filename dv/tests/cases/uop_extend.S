# A random branch whose two targets each begin with a branch taken in two passes of four. The
# micro-BTB's counter lags that pattern while TAGE reads it from the history, so a redirect target
# is often served by the micro-op cache up to a taken branch that S2 then predicts not taken.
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

  # The random branch is the last word of the packet, so both targets start at a packet base
  .balign 64
loop:
  andi t0, s2, 1
  srli s2, s2, 1
  beqz t0, 1f
  li t1, 0xb400
  xor s2, s2, t1
1:
  andi t2, s1, 2
  bnez t0, path_taken

path_fall:
  bnez t2, skip_fall
  addi a1, a1, 1
  addi a4, a4, 1
  j join
  .balign 32
path_taken:
  bnez t2, skip_taken
  addi a2, a2, 1
  addi a4, a4, 1
  j join
  .balign 32
skip_fall:
  addi a1, a1, 1
  addi a4, a4, 1
  j join
  .balign 32
skip_taken:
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
