# A packet that begins with the second half of a 32-bit instruction, entered both by a jump to
# its base, where that half runs as a compressed instruction, and by falling through from the
# packet before with the first half pending
  .option rvc
  .option norelax
  .text
  .globl main
main:
  li s1, 3000
  li s2, 0x2545
  li a0, 0
  li a1, 0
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
  bnez t0, path_a
  j path_b

path_a:
  addi a0, a0, 1
  j split + 2

  # addi t6, a0, 0x478 starts at byte 30, and its upper half 0x4785 is c.li a5, 1
  .balign 32
path_b:
  .option push
  .option norvc
  addi a1, a1, 1
  nop
  nop
  nop
  nop
  nop
  nop
  .option pop
  c.nop
split:
  .option push
  .option norvc
  addi t6, a0, 0x478
  .option pop
  c.addi s1, -1
  c.bnez s1, loop

  # Both paths run, and every pass takes one of them
  li t0, 3000
  add t1, a0, a1
  bne t1, t0, fail
  li t0, 500
  blt a0, t0, fail
  blt a1, t0, fail
  li a0, 0
  ret
fail:
  li a0, 1
  ret
