# ============================================================================
# isa_loadstore.S : Every load and store size on TCM, shared and DRAM
# ============================================================================
# spike-harts: 0

  .text
  .globl main
main:
  mv    s11, ra
  li    a0, 0x00010800
  call  sizes
  li    a0, 0x10001000
  call  sizes
  li    a0, 0x80400000
  call  sizes
  mv    ra, s11
  li    a0, 0
  ret

# Stores then loads of each width with sign and zero extension at a0
sizes:
  li    t0, 0xfedcba9876543210
  sd    t0, 0(a0)
  sd    t0, 8(a0)
  sd    zero, 16(a0)
  sd    zero, 24(a0)
  sw    t0, 16(a0)
  sh    t0, 20(a0)
  sb    t0, 22(a0)
  sb    t0, 23(a0)
  ld    t1, 0(a0)
  lw    t2, 4(a0)
  lwu   t3, 4(a0)
  lh    t4, 6(a0)
  lhu   t5, 6(a0)
  lb    t6, 7(a0)
  lbu   a1, 7(a0)
  ld    a2, 16(a0)
  lb    a3, 1(a0)
  lh    a4, 2(a0)
  lw    a5, 0(a0)
  # Store to load forwarding distance zero
  sd    a2, 24(a0)
  ld    a6, 24(a0)
  sb    t6, 25(a0)
  ld    a7, 24(a0)
  ret
