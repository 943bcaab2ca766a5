# Loop with three and four conditional branches in one packet, outcomes from a counter
  .option rvc
  .option norelax
  .text
  .globl main
main:
  li s1, 3000
  li s0, 0
  li a1, 0
  li a3, 0
  li a5, 0
  .balign 32
loop:
  c.addi s0, 1
  c.mv a0, s0
  c.andi a0, 1
  c.beqz a0, 1f
  c.addi a1, 1
1:
  c.mv a2, s0
  c.andi a2, 2
  c.bnez a2, 2f
  c.addi a3, 1
2:
  c.mv a4, s0
  c.andi a4, 4
  c.beqz a4, 3f
  c.addi a5, 1
3:
  # Three branches in consecutive halfwords
  c.mv a0, s0
  c.andi a0, 3
  c.mv a2, s0
  c.andi a2, 8
  c.beqz a0, 4f
  c.bnez a2, 4f
  c.beqz a0, 4f
  c.addi a1, 1
4:
  addi s1, s1, -1
  bnez s1, loop

  # Odd counts plus dense-group fall-throughs, bit 1 clear, bit 2 set
  li t0, 2628
  bne a1, t0, 5f
  li t0, 1500
  bne a3, t0, 5f
  bne a5, t0, 5f
  li a0, 0
  ret
5:
  li a0, 1
  ret
