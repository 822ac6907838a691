# =============================================================================
# moves_zero.S : register moves and zero idioms feeding real consumers
# =============================================================================

  .section .text.start, "ax"
  .globl _start
_start:
  la    sp, __stack_top
  li    s0, 0x1234
  li    s1, 40
  la    s2, data
  fld   fs0, 0(s2)
  fld   fs1, 8(s2)

# -----------------------------------------------------------------------------
# Move chains
# -----------------------------------------------------------------------------
loop:
  .option push
  .option norvc
  addi  t0, s0, 0
  addi  t1, t0, 0
  addi  t2, t1, 0
  .option pop
  add   s0, t2, s1
  mv    a0, s0
  mv    a1, a0
  xor   a0, a0, a0
  add   a2, a1, a0
  sub   a3, a2, a2
  add   a3, a3, a1
  li    a4, 0
  .option push
  .option norvc
  addi  a5, zero, 0
  xor   a6, a1, a1
  sub   a7, a2, a2
  .option pop
  or    a4, a4, a5
  or    a4, a4, a6
  or    a4, a4, a7
  add   s0, s0, a4
  add   s0, s0, a3

# Overwrite a moved source while the copy is still live
  mv    t3, s0
  addi  s0, s0, 1
  sub   t4, s0, t3
  add   s3, s3, t4

# -----------------------------------------------------------------------------
# FP moves
# -----------------------------------------------------------------------------
  fsgnj.d fs2, fs0, fs0
  fmv.d   fs3, fs2
  fadd.d  fs0, fs3, fs1
  fsgnj.d fs4, fs0, fs0
  fmul.d  fs5, fs4, fs1
  fsgnjn.d fs6, fs5, fs5
  fadd.d  fs1, fs1, fs6
  fsgnj.d fs1, fs1, fs1

  addi  s1, s1, -1
  bnez  s1, loop

  la    t0, out
  sd    s0, 0(t0)
  sd    s3, 8(t0)
  fsd   fs0, 16(t0)
  fsd   fs1, 24(t0)
  li    a0, 0
  li    a7, 93
  ecall

  .data
  .align 3
data:
  .double 1.5
  .double 0.0625
out:
  .zero 32
