# A loop whose code is larger than the instruction cache and whose jumps outnumber the BTB's
# entries, with data-dependent branches, so that refills, pre-decode redirects and back-end
# redirects go on together for the whole run
  .text
  .globl main
main:
  li s0, 3
  li s1, 0x2545f491
  li s2, 0xb400
  li s3, 0
outer:
  .rept 4200
  srli t0, s1, 1
  andi t1, s1, 1
  beqz t1, 1f
  xor t0, t0, s2
  addi s3, s3, 1
1:
  mv s1, t0
  j 2f
  addi s3, s3, -1
2:
  .endr
  addi s0, s0, -1
  bnez s0, outer

  # The generator must not collapse to zero
  seqz a0, s1
  ret
