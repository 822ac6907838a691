# =============================================================================
# retire_burst.S : load followed by a long run of nops
# =============================================================================

  .section .text.start, "ax"
  .globl _start
_start:
  la    sp, __stack_top
  la    s0, words
  li    s1, 16
  li    s2, 0

loop:
  # Nothing reads the load, so every nop behind it completes at dispatch
  ld    t0, 0(s0)
  .rept 240
  addi  x0, x0, 0
  .endr
  addi  s1, s1, -1
  bnez  s1, loop

  add   s2, s2, t0
  la    t1, out
  sd    s2, 0(t1)
  li    a0, 0
  li    a7, 93
  ecall

  .data
  .align 3
words:
  .dword 0x5a5a
out:
  .zero 8
