# =============================================================================
# walk_branch.S : branch on a load with a long run behind it
# =============================================================================

  .section .text.start, "ax"
  .globl _start
_start:
  la    sp, __stack_top
  la    s0, words
  li    s1, 8
  li    s2, 0

loop:
  ld    t0, 0(s0)
  beqz  t0, skip

  # Independent writes, each of which a backward walk must undo
  .rept 8
  addi  t1, zero, 1
  addi  t2, zero, 2
  addi  t3, zero, 3
  addi  t4, zero, 4
  addi  t5, zero, 5
  addi  t6, zero, 6
  .endr
skip:
  addi  s1, s1, -1
  bnez  s1, loop

  add   s2, t0, t6
  la    t1, out
  sd    s2, 0(t1)
  li    a0, 0
  li    a7, 93
  ecall

  .data
  .align 3
words:
  .dword 0x33
out:
  .zero 8
