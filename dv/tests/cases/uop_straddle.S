# Mispredicted branches whose two targets, the fall-through and the taken target, are 32-bit
# instructions at byte 30 of a 32-byte packet. Each straddles a packet end in both builds, so the
# first micro-op after the redirect is an edge instruction. The loop runs often enough for both
# targets to be served from the micro-op cache.
  .option norvc
  .option norelax
  .text
  .globl main
main:
  li s1, 1500
  li s2, 0x2545
  li a1, 0
  li a2, 0
  j loop

  .balign 64
loop:
  # Galois LFSR of 16 bits; its low bit picks the path
  andi t0, s2, 1
  srli s2, s2, 1
  beqz t0, 1f
  li t1, 0xb400
  xor s2, s2, t1
1:
  .option push
  .option rvc
  c.nop
  .option pop
  bnez t0, taken_target
  addi a1, a1, 1
  j join

  .balign 32
  .option push
  .option rvc
  .rept 15
  c.nop
  .endr
  .option pop
taken_target:
  addi a2, a2, 1
  j join

  .balign 32
join:
  addi s1, s1, -1
  bnez s1, loop

  li t0, 1500
  add t1, a1, a2
  sub a0, t1, t0
  snez a0, a0
  ret
