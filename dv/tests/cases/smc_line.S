# Code rewritten in the line after a fence.i that is the last word of its 64-byte line
  .option norvc
  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a0, 0
  li s4, 1
  li s6, 101
  call kernel

  # Sum of k over versions 1 to 100, and the fence.i in the last word of its line
  li t0, 5050
  sub a0, a0, t0
  la t1, fence
  andi t1, t1, 63
  addi t1, t1, -60
  or a0, a0, t1
  snez a0, a0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .data
  .balign 64
kernel:
  la t3, patched
version:
  # addi a0, a0, k
  slli t0, s4, 20
  li t1, 0x00050513
  or t0, t0, t1
  sw t0, 0(t3)
  .rept 8
  nop
  .endr
fence:
  fence.i
patched:
  addi a0, a0, 0
  addi s4, s4, 1
  bne s4, s6, version
  ret
