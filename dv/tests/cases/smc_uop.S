# Code rewritten between runs while the micro-op cache holds it, and fetched right behind the
# fence.i that makes the new version visible
  .option norvc
  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a0, 0
  li s4, 1
  li s6, 41
  call kernel

  # Sum over versions k of 4 k (1 + 3 (k & 3))
  li t0, 17920
  sub a0, a0, t0
  snez a0, a0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .data
  .balign 64
kernel:
  la t3, body
version:
  # addi a0, a0, k
  slli t0, s4, 20
  li t1, 0x00050513
  or t0, t0, t1

  # 1, 4, 7 or 10 runs of this version
  andi s5, s4, 3
  slli t2, s5, 1
  add s5, s5, t2
  addi s5, s5, 1
  j store

  # The fence.i ends its packet, so the rewritten code is the next block
  .balign 32
store:
  sw t0, 0(t3)
  sw t0, 4(t3)
  sw t0, 8(t3)
  sw t0, 12(t3)
  nop
  nop
  nop
  fence.i
body:
  addi a0, a0, 0
  addi a0, a0, 0
  addi a0, a0, 0
  addi a0, a0, 0
  addi s5, s5, -1
  bnez s5, body
  addi s4, s4, 1
  bne s4, s6, version
  ret
