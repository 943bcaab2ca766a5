# A call site rewritten between a call (jal ra) and a tail call (jal zero) to the same function,
# with fence.i between versions. The BTB keeps the old kind until the block commits, while the
# micro-op cache is rebuilt from the new code, so later passes hit with a stale call or return
# action that only the pre-decode check repairs.
  .option norvc
  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a0, 0
  li s4, 0
  li s6, 40
  call kernel

  # 20 call versions add 101 per pass and 20 tail-call versions add 1, 12 passes each
  li t0, 20 * 12 * 101 + 20 * 12 * 1
  sub a0, a0, t0
  snez a0, a0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .data
  .balign 64
kernel:
  addi sp, sp, -16
  sd ra, 8(sp)
  la t3, site
version:
  # Bit 7 is bit 0 of rd: jal zero and jal ra
  lw t2, 0(t3)
  xori t2, t2, 0x80
  sw t2, 0(t3)
  fence.i
  li s5, 12
pass:
  call wrap
  addi s5, s5, -1
  bnez s5, pass
  addi s4, s4, 1
  bne s4, s6, version
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  # The tail call returns from leaf straight to pass, the call comes back to site + 4
  .balign 32
wrap:
  mv t6, ra
site:
  jal zero, leaf
  addi a0, a0, 100
  mv ra, t6
  ret

  .balign 32
leaf:
  addi a0, a0, 1
  ret
