# ============================================================================
# isa_amo.S : Every AMO and LR/SC on the TCM and the shared window
# ============================================================================
# spike-harts: 0

  .text
  .globl main
main:
  mv    s11, ra
  li    a0, 0x00011000
  call  amos
  li    a0, 0x10002000
  call  amos
  mv    ra, s11
  li    a0, 0
  ret

amos:
  li    t0, 0x8000000000000005
  li    t1, -3
  li    t2, 0x00000000fffffff0
  sd    t0, 0(a0)
  sd    t2, 8(a0)
  amoswap.d a1, t1, (a0)
  amoadd.d  a2, t0, (a0)
  amoxor.d  a3, t2, (a0)
  amoand.d  a4, t0, (a0)
  amoor.d   a5, t1, (a0)
  amomin.d  a6, t0, (a0)
  amomax.d  a7, t2, (a0)
  amominu.d s0, t1, (a0)
  amomaxu.d s1, t0, (a0)
  addi  t5, a0, 8
  addi  t6, a0, 12
  amoswap.w s2, t1, (t5)
  amoadd.w  s3, t0, (t5)
  amoxor.w  s4, t2, (t6)
  amoand.w  s5, t0, (t5)
  amoor.w   s6, t1, (t6)
  amomin.w  s7, t2, (t5)
  amomax.w  s8, t2, (t6)
  amominu.w s9, t1, (t5)
  amomaxu.w s10, t0, (t6)
  amoadd.d.aqrl t3, t1, (a0)
  ld    t4, 0(a0)
  ld    a1, 8(a0)

  # LR/SC pair that succeeds, then failures
  lr.d  t3, (a0)
  addi  t3, t3, 1
  sc.d  t4, t3, (a0)
  sc.d  t5, t3, (a0)
  addi  t5, a0, 8
  addi  t6, a0, 12
  lr.w  t3, (t5)
  sc.w  t4, t3, (t6)
  lr.w.aq t3, (t5)
  sc.w.rl t4, t1, (t5)
  ld    t6, 0(a0)
  ld    t6, 8(a0)
  ret
