# Start-up code for the bare-metal test programs
  .option norvc
  .section .text.init, "ax"
  .globl _start
_start:
  la sp, _stack_top
  li t0, 0x2000
  csrs mstatus, t0

  # Clear .bss
  la t0, _bss_start
  la t1, _bss_end
1:
  bgeu t0, t1, 2f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 1b
2:
  call main

  # Exit code to the host: zero passes
  .globl _sq_exit
_sq_exit:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
  .globl _sq_end
_sq_end:
  j _sq_end

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
