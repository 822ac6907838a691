# =============================================================================
# load_fanout.S : each load read by four independent ALU ops
# =============================================================================

  .section .text.start, "ax"
  .globl _start
_start:
  la    sp, __stack_top
  la    s0, words
  li    s1, 240
  li    s2, 1
  li    s3, 2
  li    s4, 3
  li    s5, 4
  li    s6, 0
  li    s7, 0
  li    s8, 0
  li    s9, 0

loop:
  ld    a0, 0(s0)
  add   t0, a0, s2
  add   t1, a0, s3
  add   t2, a0, s4
  add   t3, a0, s5
  add   s6, s6, t0
  xor   s7, s7, t1
  add   s8, s8, t2
  xor   s9, s9, t3
  addi  s2, s2, 1
  addi  s1, s1, -1
  bnez  s1, loop

  add   s6, s6, s7
  add   s8, s8, s9
  la    t1, out
  sd    s6, 0(t1)
  sd    s8, 8(t1)
  li    a0, 0
  li    a7, 93
  ecall

  .data
  .align 3
words:
  .dword 0x1234
out:
  .zero 16
