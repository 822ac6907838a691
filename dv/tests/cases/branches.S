# =============================================================================
# branches.S : LFSR-driven branches that defeat a simple predictor
# =============================================================================

  .section .text.start, "ax"
  .globl _start
_start:
  la    sp, __stack_top
  li    s0, 0xace1
  li    s1, 300
  li    s2, 0
  li    s3, 0

loop:
  # 16-bit Galois LFSR step
  andi  t0, s0, 1
  srli  s0, s0, 1
  beqz  t0, no_tap
  li    t1, 0xb400
  xor   s0, s0, t1
no_tap:
  andi  t2, s0, 6
  beqz  t2, path_a
  andi  t3, s0, 0x30
  bltu  t3, s1, path_b
  addi  s2, s2, 3
  j     join
path_a:
  addi  s2, s2, -5
  blt   s2, zero, clip
  j     join
clip:
  li    s2, 0
  j     join
path_b:
  slli  t4, s0, 2
  bge   t4, s2, bump
  sub   s3, s3, t4
  j     join
bump:
  add   s3, s3, t4
join:
  addi  s1, s1, -1
  bnez  s1, loop

  la    t0, out
  sd    s2, 0(t0)
  sd    s3, 8(t0)
  li    a0, 0
  li    a7, 93
  ecall

  .data
  .align 3
out:
  .zero 16
