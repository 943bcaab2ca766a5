# Fused pairs whose first instruction straddles a packet end in both builds: a lui/addi and an
# auipc/jalr call, each at byte 30 of a 32-byte packet. Each pair is reached by an always-taken
# branch, so its block starts at the last halfword and holds only the first half of the lui or
# auipc, and by a random branch that the back end redirects into it in about a quarter of the
# passes.
  .option norvc
  .option norelax
  .text
  .globl main
main:
  # The calls below overwrite ra
  mv s3, ra
  li s1, 1500
  li s2, 0x2545
  li s4, 0xb400
  li a1, 0
  li a2, 0
  j loop

  .balign 64
loop:
  # Galois LFSR of 16 bits, stepped without a branch so that only the path branch sees its bit
  andi t0, s2, 1
  srli s2, s2, 1
  neg t1, t0
  and t1, t1, s4
  xor s2, s2, t1
  bnez t0, li_edge
  beq zero, zero, li_edge

  # Fifteen compressed no-ops put the pair at byte 30 of its packet
  .balign 32
  .option push
  .option rvc
  .rept 15
  c.nop
  .endr
  .option pop
li_edge:
  lui t2, 0x12345
  addi t2, t2, 0x123
  add a1, a1, t2

  # Next LFSR step for the call path
  andi t0, s2, 1
  srli s2, s2, 1
  neg t1, t0
  and t1, t1, s4
  xor s2, s2, t1
  bnez t0, call_edge
  beq zero, zero, call_edge

  .balign 32
  .option push
  .option rvc
  .rept 15
  c.nop
  .endr
  .option pop
call_edge:
  call count_call
  j join

  .balign 32
count_call:
  addi a2, a2, 1
  ret

  .balign 32
join:
  addi s1, s1, -1
  bnez s1, loop

  # Every pass adds the full constant once and calls once
  li t0, 1500
  li t1, 0x12345123
  mul t1, t1, t0
  sub t1, a1, t1
  sub t3, a2, t0
  or a0, t1, t3
  snez a0, a0
  mv ra, s3
  ret
