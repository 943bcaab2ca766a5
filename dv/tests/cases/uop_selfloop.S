# Single-block loops at a packet base that branch back to their own start, so that every pass
# starts at a predicted-taken target and is looked up in the micro-op cache
  .option norvc
  .option norelax
  .text
  .globl main
main:
  li s1, 12000
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0

  # Eight full-size instructions: one block in 32-byte packets
  .balign 32
loop_eight:
  addi a0, a0, 1
  add a1, a1, a0
  xor a2, a2, a1
  addi a3, a3, 3
  add a4, a4, a3
  sub a2, a2, a0
  addi s1, s1, -1
  bne s1, zero, loop_eight

  # Four full-size instructions: one block in 16-byte packets
  li s1, 12000
  li a5, 0
  .balign 32
loop_four:
  addi a5, a5, 1
  add a1, a1, a5
  addi s1, s1, -1
  bne s1, zero, loop_four

  # a0 and a5 count one per pass, a3 three
  li t0, 12000
  sub t1, a0, t0
  sub t2, a5, t0
  li t0, 36000
  sub t3, a3, t0
  or a0, t1, t2
  or a0, a0, t3
  snez a0, a0
  ret
