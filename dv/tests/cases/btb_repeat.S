# Short loops closed by a jump that misses the BTB. Pre-decode redirects every pass until the
# block's first BTB write lands, so several passes of each loop commit as BTB misses.
  .option norvc
  .option norelax
  .text
  .globl main
main:
  li a0, 0

  .rept 128
  li s1, 12
  .balign 32
1:
  addi a0, a0, 1
  addi s1, s1, -1
  beqz s1, 2f
  j 1b
2:
  .endr

  # a0 counts 12 per loop
  li t0, 12 * 128
  sub a0, a0, t0
  snez a0, a0
  ret
