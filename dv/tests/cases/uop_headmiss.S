# Loop heads held in the micro-op cache, each entered by a jump from a stub whose line keeps
# missing the instruction cache and followed by a second block that the micro-op cache holds. The
# six stubs lie 16 KiB apart in one I-cache set of four ways in both builds, and at different
# 16-byte offsets so that they spread over the BTB's sets. While a stub waits for its refill, the
# predictor runs ahead on the learned jumps and fills the FTQ.
  .option norvc
  .option norelax
  .text
  .globl main
main:
  li s1, 400
  li a0, 0
  li a1, 0
  li a4, 0
  j head_0

  # One head per packet, each a taken target
  .balign 1024
head_0:
  addi a0, a0, 1
  addi a2, a1, 7
  xor a3, a3, a2
  jal zero, tail_0
  .balign 32
head_1:
  addi a0, a0, 2
  addi a2, a1, 5
  xor a3, a3, a2
  jal zero, tail_1
  .balign 32
head_2:
  addi a0, a0, 3
  addi a2, a1, 3
  xor a3, a3, a2
  jal zero, tail_2
  .balign 32
head_3:
  addi a0, a0, 4
  addi a2, a1, 1
  xor a3, a3, a2
  jal zero, tail_3
  .balign 32
head_4:
  addi a0, a0, 5
  addi a2, a1, 2
  xor a3, a3, a2
  jal zero, tail_4
  .balign 32
head_5:
  addi a0, a0, 6
  addi a2, a1, 4
  xor a3, a3, a2
  jal zero, tail_5
  .balign 32
tail_0:
  addi a4, a4, 1
  xor a3, a3, a0
  jal zero, stub_0
  .balign 32
tail_1:
  addi a4, a4, 1
  xor a3, a3, a0
  jal zero, stub_1
  .balign 32
tail_2:
  addi a4, a4, 1
  xor a3, a3, a0
  jal zero, stub_2
  .balign 32
tail_3:
  addi a4, a4, 1
  xor a3, a3, a0
  jal zero, stub_3
  .balign 32
tail_4:
  addi a4, a4, 1
  xor a3, a3, a0
  jal zero, stub_4
  .balign 32
tail_5:
  addi a4, a4, 1
  xor a3, a3, a0
  jal zero, stub_5
  .balign 32
head_6:
  addi s1, s1, -1
  bne s1, zero, head_0

  # a0 gains 21 per pass, a1 gains 21 in the stubs, a4 one in each tail
  li t0, 400 * 21
  sub t1, a0, t0
  sub t2, a1, t0
  or t1, t1, t2
  li t0, 400 * 6
  sub t2, a4, t0
  or a0, t1, t2
  snez a0, a0
  ret

  # Stubs: compressed adds and a jump back, within one 16-byte packet
  .option rvc
  .balign 16384
stub_0:
  c.addi a1, 1
  jal zero, head_1
  .balign 16384
  .skip 16
stub_1:
  c.addi a1, 1
  c.addi a1, 1
  jal zero, head_2
  .balign 16384
  .skip 32
stub_2:
  c.addi a1, 1
  c.addi a1, 1
  c.addi a1, 1
  jal zero, head_3
  .balign 16384
  .skip 48
stub_3:
  c.addi a1, 1
  c.addi a1, 1
  c.addi a1, 1
  c.addi a1, 1
  jal zero, head_4
  .balign 16384
stub_4:
  c.addi a1, 1
  c.addi a1, 1
  c.addi a1, 1
  c.addi a1, 1
  c.addi a1, 1
  jal zero, head_5
  .balign 16384
  .skip 16
stub_5:
  c.addi a1, 1
  c.addi a1, 1
  c.addi a1, 1
  c.addi a1, 1
  c.addi a1, 1
  c.addi a1, 1
  jal zero, head_6
