# Loops of sixteen blocks in consecutive packets, each a branch that alternates between iterations
  .option norvc
  .option norelax
  .text
  .globl main
main:
  li s1, 1500
  li s0, 0
  li t0, 0
  li a0, 0
  j wide

# Sixteen 32-byte blocks
  .balign 32
wide:
  .rept 16
  bnez t0, 1f
  addi a0, a0, 1
  nop
  nop
  nop
  nop
  nop
  nop
  .balign 32
1:
  .endr
  addi s0, s0, 1
  andi t0, s0, 1
  blt s0, s1, wide

  # Each iteration adds the count of its not-taken blocks
  li t1, 16 * 750
  bne a0, t1, fail
  li s0, 0
  li t0, 0
  li a0, 0
  j narrow

# Sixteen 16-byte blocks
  .balign 32
narrow:
  .rept 16
  bnez t0, 1f
  addi a0, a0, 1
  nop
  nop
  .balign 16
1:
  .endr
  addi s0, s0, 1
  andi t0, s0, 1
  blt s0, s1, narrow

  li t1, 16 * 750
  bne a0, t1, fail
  li a0, 0
  ret

fail:
  li a0, 1
  ret
