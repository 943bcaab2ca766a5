# Code rewritten by a block that ends in fence.i and a jump to a chain of one-jump blocks. The
# chain still hits the micro-op cache before the fence.i takes effect, and its lookups keep the
# bank of the fence.i block busy, so that block's row waits in the fill buffer when fence.i
# arrives. Every block starts a 64-byte line, which puts them all in bank 0 of both builds.
  .option norvc
  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a0, 0
  li a1, 0
  li s4, 1
  li s6, 41
  call kernel

  # Sum over versions k of 3 k, and 16 chain blocks in each of the 120 passes
  li t0, 2460
  sub a0, a0, t0
  li t1, 1920
  sub a1, a1, t1
  or a0, a0, a1
  snez a0, a0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .data
  .balign 64
kernel:
  la t3, chain
  j version

  # The version block ends in a jump, so the chain's hits follow its row straight away
  .balign 64
version:
  # addi a0, a0, k
  slli t0, s4, 20
  li t1, 0x00050513
  or t1, t1, t0
  sw t1, 0(t3)
  li s5, 3
  fence.i
  j chain

  .balign 64
chain:
  addi a0, a0, 0
  j 1f
  .balign 64
1:
  .rept 16
  addi a1, a1, 1
  j 2f
  .balign 64
2:
  .endr
  addi s5, s5, -1
  bnez s5, chain
  addi s4, s4, 1
  bne s4, s6, version
  ret
