# Nested counted loops whose two back edges share one 16-byte packet
  .option norvc
  .option norelax
  .text
  .globl main
main:
  li s1, 0x2545f491
  li s3, 0
  li s4, 0
  la s5, trips
  la s6, trips_end

  # Each table row gives the outer and the inner trip count of one run of the nest
next_run:
  lhu a3, 0(s5)
  lhu a5, 2(s5)

  # The nest starts a 32-byte packet. The random branch sits in the first 16 bytes, and the two
  # back edges at bytes 48 and 56, so both builds see them in one packet of their own.
  .balign 32
outer:
  mv a4, a5
inner:
  andi t1, s1, 4
  beqz t1, skip
  addi s3, s3, 1
skip:
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0
  addi s4, s4, 1
  addi a4, a4, -1
inner_edge:
  bnez a4, inner
  addi a3, a3, -1
outer_edge:
  bnez a3, outer
  addi s5, s5, 4
  bltu s5, s6, next_run

  # Every inner pass was counted, and the back edges sat where the packets need them
  la t1, passes_total
  lw t0, 0(t1)
  sub a0, s4, t0
  la t1, outer
  la t2, inner_edge
  sub t2, t2, t1
  addi t2, t2, -48
  or a0, a0, t2
  la t2, outer_edge
  sub t2, t2, t1
  addi t2, t2, -56
  or a0, a0, t2
  snez a0, a0
  ret

  .section .rodata
  .balign 4
passes_total:
  .word 12 * (6 * 9) + 12 * (4 * 23) + 14 * (10 * 3) + 8 * (3 * 60) + 12 * (5 * 17) + 16 * (8 * 2)
  .balign 2
trips:
  .rept 12
  .half 6, 9
  .endr
  .rept 12
  .half 4, 23
  .endr
  .rept 14
  .half 10, 3
  .endr
  .rept 8
  .half 3, 60
  .endr
  .rept 12
  .half 5, 17
  .endr
  .rept 16
  .half 8, 2
  .endr
trips_end:
