# =============================================================================
# walk_long.S : branches on loads ahead of a long branch-dense run
# =============================================================================

  .section .text.start, "ax"
  .globl _start
_start:
  la    sp, __stack_top
  la    s0, words
  li    s1, 12
  li    s2, 0
  li    s3, 5
  li    s4, 5

loop:
  # Nops give the loop branch and the last branches of the run time to
  # resolve, so that the first two branches below find both checkpoints free
  .rept 48
  addi  x0, x0, 0
  .endr

  # Three branches on loads, none of them taken
  ld    a0, 0(s0)
  beqz  a0, skip
  ld    a1, 8(s0)
  beqz  a1, skip
  ld    a2, 16(s0)
  beqz  a2, skip

  # Every branch here is ready at rename and never taken, and every ALU op
  # issues, so the youngest op on a port is the youngest renamed one. One op
  # in three writes a register, so a window of 300 ops fits the integer pool.
  .rept 110
  bne   s3, s4, skip
  addi  t1, s3, 1
  bne   s3, s4, skip
  .endr
  add   s2, s2, t1
skip:
  addi  s1, s1, -1
  bnez  s1, loop

  add   s2, s2, a2
  la    t1, out
  sd    s2, 0(t1)
  li    a0, 0
  li    a7, 93
  ecall

  .data
  .align 3
words:
  .dword 0x11, 0x22, 0x33
out:
  .zero 8
