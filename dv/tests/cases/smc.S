# Code written at run time, made visible by fence.i, run, then rewritten and run again
  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a0, 0

  # First version adds 5
  li a1, 0x00550513
  call install
  li s1, 20
1:
  call patch
  addi s1, s1, -1
  bnez s1, 1b
  li t0, 100
  bne a0, t0, fail

  # Second version adds 7
  li a1, 0x00750513
  call install
  li s1, 20
2:
  call patch
  addi s1, s1, -1
  bnez s1, 2b
  li t0, 240
  bne a0, t0, fail

  # Third version holds a branch that falls through to an add
  li a1, 0x00a05463
  li a2, 0x00150513
  call install_branch
  li s1, 10
3:
  call patch
  addi s1, s1, -1
  bnez s1, 3b
  li t0, 250
  bne a0, t0, fail

  li a0, 0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
fail:
  li a0, 1
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

# Write one instruction (a1) and a return into the patch area
install:
  la t0, patch
  sw a1, 0(t0)
  li t1, 0x00008067
  sw t1, 4(t0)
  fence.i
  ret

# Write "blez a0, +8; addi a0, a0, 1; ret" into the patch area
install_branch:
  la t0, patch
  sw a1, 0(t0)
  sw a2, 4(t0)
  li t1, 0x00008067
  sw t1, 8(t0)
  fence.i
  ret

  .data
  .balign 64
patch:
  .word 0x00008067
  .word 0x00008067
  .word 0x00008067
  .word 0x00008067
