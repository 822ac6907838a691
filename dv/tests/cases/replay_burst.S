# =============================================================================
# replay_burst.S : one load feeding a packet on every issue port
# =============================================================================

  .section .text.start, "ax"
  .globl _start
_start:
  la    x1, pointer
  li    x2, 2
  fcvt.d.l f1, x2
  li    x28, 4

round:
  fence

  # Every op below reads x3, so all of them wait on the load
  ld    x3, 0(x1)
  mul   x10, x3, x2
  add   x11, x3, x2
  xor   x12, x3, x2
  beq   x3, x2, fail
  blt   x3, x0, fail
  ld    x13, 0(x3)
  ld    x14, 8(x3)
  sd    x3, 16(x3)
  fcvt.d.l f2, x3
  fcvt.d.lu f3, x3

  fadd.d f1, f1, f2
  addi  x28, x28, -1
  bnez  x28, round

  li    a0, 0
  li    a7, 93
  ecall

fail:
  li    a0, 1
  li    a7, 93
  ecall

  .data
  .align 3
pointer:
  .dword buffer
buffer:
  .dword 0x1111, 0x2222, 0
