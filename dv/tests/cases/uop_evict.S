# Six functions 16 KiB apart share one instruction-cache set of four ways in both builds, so
# every round of calls evicts lines whose blocks the micro-op cache has just built or holds
  .option norvc
  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  li s1, 300
  li a0, 0
loop:
  call func_0
  call func_1
  call func_2
  call func_3
  call func_4
  call func_5
  call func_0
  call func_2
  call func_4
  addi s1, s1, -1
  bnez s1, loop

  # (1 + 2 + 3 + 4 + 5 + 6 + 1 + 3 + 5) per round
  li t0, 300 * 30
  sub a0, a0, t0
  snez a0, a0
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .balign 16384
func_0:
  addi a0, a0, 1
  ret
  .balign 16384
func_1:
  addi a0, a0, 2
  ret
  .balign 16384
func_2:
  addi a0, a0, 3
  ret
  .balign 16384
func_3:
  addi a0, a0, 4
  ret
  .balign 16384
func_4:
  addi a0, a0, 5
  ret
  .balign 16384
func_5:
  addi a0, a0, 6
  ret
