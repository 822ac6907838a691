# =============================================================================
# rob_fill.S : a load ahead of nops and ready branches
# =============================================================================

  .section .text.start, "ax"
  .globl _start
_start:
  la    sp, __stack_top
  la    s0, words
  li    s1, 30
  li    s2, 0
  li    s3, 5
  li    s4, 6

loop:
  # The load and the five ALU ops behind it take the thread's integer
  # registers until the load retires. Nops complete at dispatch and the
  # branches are ready at rename, so the window behind a missed load grows
  # without a register or a queue entry, while most ops of a wrong path
  # wait for a register. The second branch of each pair often finds the
  # only checkpoint taken by the first, and then recovers by a walk. A branch in
  # every eight ops puts an issued op in every ROB segment.
  ld    a0, 0(s0)
  addi  t0, s3, 1
  addi  t1, s3, 2
  addi  t2, s3, 3
  addi  t3, s3, 4
  addi  t4, s3, 5
  .rept 16
  .rept 5
  addi  x0, x0, 0
  .endr
  beq   s3, s4, skip
  bne   s3, s3, skip
  .endr
  add   s2, s2, a0
  add   s2, s2, t4
skip:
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
  .dword 0x77
out:
  .zero 8
