# Loop whose 32-bit instructions straddle 32-byte packets and a 4 KiB page
  .option rvc
  .option norelax
  .text
  .globl main
main:
  li s1, 2000
  li a0, 0
  li a1, 0
  li a3, 0
  li a4, 0
  li a5, 0
  j loop

  # Filler up to the last 40 bytes of a page, never run
  .balign 4096
page_head:
  .rept (4096 - 40) / 2
  c.nop
  .endr

loop:
  c.addi a0, 1
  c.addi a3, 2
  .rept 17
  c.nop
  .endr
  # Crosses the packet and the page
page_cross:
  .option push
  .option norvc
  addi a1, a1, 1
  .option pop
  c.addi a3, 1
  .rept 13
  c.nop
  .endr
packet_cross:
  .option push
  .option norvc
  addi s1, s1, -1
  .option pop
  c.j jump_target
  .rept 29
  c.nop
  .endr
  # Taken jump lands on the first half of a straddling instruction
jump_target:
  .option push
  .option norvc
  addi a5, a5, 1
  .option pop
  c.addi a4, 1
  .rept 13
  c.nop
  .endr
  # Straddling loop branch, seen at offset 0 of the next packet
branch_cross:
  .option push
  .option norvc
  bne s1, zero, loop
  .option pop

  li t0, 2000
  bne a0, t0, 1f
  bne a1, t0, 1f
  bne a5, t0, 1f
  li a0, 0
  ret
1:
  li a0, 1
  ret

