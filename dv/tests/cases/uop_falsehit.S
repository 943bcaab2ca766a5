# A loop body rewritten so that a jump the predictors learned becomes an add, and back again.
# The first pass of a version is built into the micro-op cache while the BTB still holds the old
# jump, so the following passes hit the micro-op cache with a false BTB hit.
  .option norvc
  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a0, 0
  li s4, 0
  li s6, 60
  call kernel

  # 30 versions with the jump and 30 without, 12 passes each
  li t0, 30 * 12 * 1 + 30 * 12 * 203
  sub a0, a0, t0
  snez a0, a0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  # Word 1 of the body in each version, copied from here
jump_word:
  j jump_word + 12
add_word:
  addi a0, a0, 2

  .data
  .balign 64
kernel:
  la t3, body
  la t4, jump_word
  la t5, add_word
version:
  andi t0, s4, 1
  mv t1, t4
  beqz t0, 1f
  mv t1, t5
1:
  lw t2, 0(t1)
  sw t2, 4(t3)
  fence.i
  li s5, 12
  j body

  .balign 32
body:
  addi a0, a0, 1
  j body + 16
  addi a0, a0, 100
  addi a0, a0, 100
  addi s5, s5, -1
  bnez s5, body
  addi s4, s4, 1
  bne s4, s6, version
  ret
