# =============================================================================
# crt0.S : start code, stack and exit for C test programs
# =============================================================================

  .section .text.start, "ax"
  .globl _start
_start:
  # QEMU hands over a host stack pointer that differs between runs, so the
  # program moves to its own stack before anything reads sp.
  la    sp, __stack_top
  call  main
  li    a7, 93
  ecall
