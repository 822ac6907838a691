# =============================================================================
# retire_mispredict.S : divide, branch and new path ahead of a retire burst
# =============================================================================

#ifndef RETIRE_WIDTH
#define RETIRE_WIDTH 6
#endif
#define NEW_PATH (14 * RETIRE_WIDTH)

  .section .text.start, "ax"
  .globl _start
_start:
  li    x1, 1
  li    x2, 2
  li    x3, 0x4000000000000000
  li    x4, 1
  li    x5, 5
  li    x6, 6
  li    x7, 7
  li    x28, 4

round:
  # Nothing older is in flight past the fence
  fence

  # A quotient of 63 bits takes the longest divide, 36 cycles
  div   x8, x3, x4
  .rept RETIRE_WIDTH - 1
  addi  x9, x5, 3
  .endr
  beq   x1, x2, next

  # New path, every op ready at rename
  .rept NEW_PATH / 3
  addi  x10, x6, 5
  addi  x11, x6, 6
  addi  x12, x7, 7
  .endr

next:
  addi  x28, x28, -1
  bnez  x28, round

  li    a0, 0
  li    a7, 93
  ecall
