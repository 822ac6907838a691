# =============================================================================
# store_runs.S : long runs of independent stores with few loads
# =============================================================================

  .equ  ROW_BYTES, 128
  .equ  ROWS,      48
  .equ  PASSES,    10

  .section .text.start, "ax"
  .globl _start
_start:
  la    sp, __stack_top
  la    s0, rows
  li    s1, PASSES
  li    s2, 0x9e3779b97f4a7c15
  li    s3, 0x2545f4914f6cdd1d
  li    s4, 0

  # Seeds
  li    a0, 0x0123456789abcdef
  li    a1, 0x1111111111111111
  li    a2, 0x2222222222222222
  li    a3, 0x3333333333333333
  li    a4, 0x4444444444444444
  li    a5, 0x5555555555555555
  li    a6, 0x6666666666666666
  li    a7, 0x7777777777777777
  fmv.d.x f0, a0
  fmv.d.x f1, a1
  fmv.d.x f2, a2
  fmv.d.x f3, a3
  fmv.d.x f4, a4
  fmv.d.x f5, a5

pass:
  mv    t0, s0
  li    t1, ROW_BYTES * ROWS
  add   t1, t1, s0

row:
  # Eight doublewords
  sd    a0, 0(t0)
  sd    a1, 8(t0)
  sd    a2, 16(t0)
  sd    a3, 24(t0)
  sd    a4, 32(t0)
  sd    a5, 40(t0)
  sd    a6, 48(t0)
  sd    a7, 56(t0)

  # New values, each from its own register
  add   a0, a0, s2
  xor   a1, a1, s3
  addi  a2, a2, 77
  slli  a3, a3, 1
  add   a4, a4, a0
  srli  a5, a5, 3
  xor   a6, a6, a1
  addi  a7, a7, -5

  # Words, halves and bytes
  sw    a0, 64(t0)
  sw    a1, 68(t0)
  sw    a2, 72(t0)
  sw    a3, 76(t0)
  sh    a4, 80(t0)
  sh    a5, 82(t0)
  sb    a6, 84(t0)
  sb    a7, 85(t0)

  # One load a row, from the row before
  ld    t2, -ROW_BYTES(t0)
  add   s4, s4, t2

  # FP doublewords
  fsd   f0, 88(t0)
  fsd   f1, 96(t0)
  fsd   f2, 104(t0)
  fsd   f3, 112(t0)
  fsd   f4, 120(t0)
  sd    s4, 0(sp)

  addi  t0, t0, ROW_BYTES
  bltu  t0, t1, row

  addi  s1, s1, -1
  bnez  s1, pass

  # Checksum of the last pass
  mv    t0, s0
  li    t3, 0
sum:
  ld    t2, 0(t0)
  add   t3, t3, t2
  ld    t2, 64(t0)
  xor   t3, t3, t2
  addi  t0, t0, ROW_BYTES
  bltu  t0, t1, sum

  la    t4, out
  sd    t3, 0(t4)
  sd    s4, 8(t4)
  li    a0, 0
  li    a7, 93
  ecall

  .data
  .align 3
  .zero ROW_BYTES
rows:
  .zero ROW_BYTES * ROWS
out:
  .zero 16
