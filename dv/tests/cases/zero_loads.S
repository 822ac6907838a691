# =============================================================================
# zero_loads.S : pairs of loads to x0 among ordinary work
# =============================================================================

  .section .text.start, "ax"
  .globl _start
_start:
  la    sp, __stack_top
  la    s0, words
  li    s1, 120
  li    s2, 0
  li    s3, 7

loop:
  # Neither load of the pair writes a register, so nothing waits on them
  ld    x0, 0(s0)
  ld    x0, 8(s0)
  addi  s3, s3, 3
  xor   s2, s2, s3
  ld    t0, 16(s0)
  add   s2, s2, t0
  slli  t1, s3, 2
  sub   s2, s2, t1
  lw    x0, 24(s0)
  ld    x0, 32(s0)
  add   t2, s2, s3
  or    s2, s2, t2
  addi  s1, s1, -1
  bnez  s1, loop

  la    t1, out
  sd    s2, 0(t1)
  li    a0, 0
  li    a7, 93
  ecall

  .data
  .align 3
words:
  .dword 0x11, 0x22, 0x33, 0x44, 0x55
out:
  .zero 8
