# =============================================================================
# reg_hold.S : every integer register live, then ALU runs behind loads
# =============================================================================

  .section .text.start, "ax"
  .globl _start
_start:
  la    sp, __stack_top
  la    s11, data
  li    s10, 1200
  li    ra,  3
  li    gp,  5
  li    tp,  6
  li    t0,  7
  li    t1,  8
  li    t2,  9
  li    s0,  10
  li    s1,  11
  li    a0,  12
  li    a1,  13
  li    a2,  14
  li    a3,  15
  li    a4,  16
  li    a5,  17
  li    a6,  18
  li    a7,  19
  li    s2,  20
  li    s3,  21
  li    s4,  22
  li    s5,  23
  li    s6,  24
  li    s7,  25
  li    s8,  26
  li    s9,  27
  li    t3,  30
  li    t4,  31
  li    t5,  32
  li    t6,  33

# -----------------------------------------------------------------------------
# Two loads, then ALU ops that do not wait for them
# -----------------------------------------------------------------------------
loop:
  ld    t0, 0(s11)
  ld    t1, 8(s11)
  addi  ra,  ra, 2
  addi  gp,  gp, 3
  addi  tp,  tp, 4
  addi  t2,  t2, 5
  addi  s0,  s0, 6
  addi  s1,  s1, 7
  addi  a0,  a0, 1
  addi  a1,  a1, 2
  addi  a2,  a2, 3
  addi  a3,  a3, 4
  addi  a4,  a4, 5
  addi  a5,  a5, 6
  addi  a6,  a6, 7
  addi  a7,  a7, 1
  addi  s2,  s2, 2
  addi  s3,  s3, 3
  addi  s4,  s4, 4
  addi  s5,  s5, 5
  addi  s6,  s6, 6
  addi  s7,  s7, 7
  addi  s8,  s8, 1
  addi  t3,  t3, 2
  addi  t4,  t4, 3
  addi  t5,  t5, 4
  addi  t6,  t6, 5
  addi  ra,  ra, 6
  addi  gp,  gp, 7
  addi  tp,  tp, 1
  addi  t2,  t2, 2
  addi  s0,  s0, 3
  addi  s1,  s1, 4
  addi  a0,  a0, 5
  addi  a1,  a1, 6
  addi  a2,  a2, 7
  addi  a3,  a3, 1
  addi  a4,  a4, 2
  addi  a5,  a5, 3
  addi  a6,  a6, 4
  addi  a7,  a7, 5
  addi  s2,  s2, 6
  addi  s3,  s3, 7
  addi  s4,  s4, 1
  addi  s5,  s5, 2
  addi  s6,  s6, 3
  addi  s7,  s7, 4
  addi  s8,  s8, 5
  addi  t3,  t3, 6
  addi  t4,  t4, 7
  addi  t5,  t5, 1
  addi  t6,  t6, 2
  add   s9, t0, t1
  xor   s9, s9, s10
  sd    s9, 16(s11)
  addi  s10, s10, -1
  bnez  s10, loop

  li    a7, 93
  li    a0, 0
  ecall

  .section .data
  .balign 8
data:
  .dword 0x1234
  .dword 0x5678
  .dword 0
