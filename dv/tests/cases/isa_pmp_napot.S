# ============================================================================
# isa_pmp_napot.S : PMP NAPOT regions from 8 bytes to 64 KiB
# ============================================================================
# spike-harts: 0

#include "jv_test.h"

#define REGION      0x10010000
#define PMP_CODE    ((0x80000000 >> 2) | 0x1FFFFFF)
#define CFG_REGION  0x1B
#define CFG_CODE    0x1F

# Runs the user routine at \entry in U mode. It ends in ecall, which brings
# the hart back to \back in M mode with mcause in s4.
.macro user_probe entry, back
  la    s9, \back
  la    t0, \entry
  csrw  mepc, t0
  li    t0, 0x1800
  csrc  mstatus, t0
  mret
.endm

.macro expect reg, value, code
  li    t6, \value
  li    a0, \code
  bne   \reg, t6, fail
.endm

# One region of \size bytes at \base, readable and writable from U mode. The
# size is coded by the trailing ones of pmpaddr0. The words at both ends are
# reachable and the words just outside fault, two loads and two stores.
.macro napot base, size, code
  li    s0, \base - 8
  li    s1, \base + \size - 8
  li    s2, \base + \size
  li    s3, \base
  .irp reg, s0, s1, s2, s3
    sd    \reg, 0(\reg)
  .endr
  fence

  li    t0, (\base >> 2) | ((\size >> 3) - 1)
  csrw  pmpaddr0, t0
  csrr  t1, pmpaddr0
  li    a0, \code
  bne   t0, t1, fail

  li    s8, 0
  li    a7, 0
  user_probe user_edges, 1f
1:
  expect s4, CAUSE_USER_ECALL, \code + 1
  expect s5, \base, \code + 2
  expect s6, \base + \size - 8, \code + 3
  expect s8, 2 * CAUSE_LOAD_ACCESS + 2 * CAUSE_STORE_ACCESS, \code + 4
  expect a7, 2 * (\base - 8) + 2 * (\base + \size), \code + 5
  ld    t0, 0(s0)
  expect t0, \base - 8, \code + 6
  ld    t0, 0(s2)
  expect t0, \base + \size, \code + 7
  ld    t0, 0(s1)
  expect t0, \base, \code + 8
.endm

  .text
  .globl main
main:
  mv    s11, ra
  csrr  s10, mtvec
  la    t0, napot_trap
  csrw  mtvec, t0

  # Entry 0 is the region under test, entry 7 covers the program
  li    t0, PMP_CODE
  csrw  pmpaddr7, t0
  li    t0, (CFG_CODE << 56) | CFG_REGION
  csrw  pmpcfg0, t0

  # Each size at a base aligned to twice the size, then at one that is not,
  # so the address bit just above the trailing ones is both 0 and 1
  napot REGION, 8, 0x10
  napot (REGION+8), 8, 0x18
  napot REGION, 16, 0x20
  napot (REGION+16), 16, 0x28
  napot REGION, 32, 0x30
  napot (REGION+32), 32, 0x38
  napot REGION, 64, 0x40
  napot (REGION+64), 64, 0x48
  napot REGION, 128, 0x50
  napot (REGION+128), 128, 0x58
  napot REGION, 1024, 0x60
  napot (REGION+1024), 1024, 0x68
  napot REGION, 4096, 0x70
  napot (REGION+4096), 4096, 0x78
  napot REGION, 16384, 0x80
  napot (REGION+16384), 16384, 0x88
  napot REGION, 65536, 0x90
  napot (REGION+65536), 65536, 0x98

  csrw  pmpcfg0, zero
  csrw  mtvec, s10
  li    a0, 0
fail:
  mv    ra, s11
  ret

# ============================================================================
# Trap handler
# ============================================================================
# An access fault is counted, its cause and address are summed, and the user
# routine resumes after the access. The ecall returns to M mode.
  .balign 4
napot_trap:
  csrr  t3, mcause
  csrr  t4, mtval
  li    t5, CAUSE_USER_ECALL
  beq   t3, t5, 1f
  add   s8, s8, t3
  add   a7, a7, t4
  csrr  t5, mepc
  addi  t5, t5, 4
  csrw  mepc, t5
  mret
1:
  mv    s4, t3
  jr    s9

# ============================================================================
# User routine
# ============================================================================
user_edges:
  ld    s5, 0(s3)
  ld    s6, 0(s1)
  ld    t0, 0(s0)
  ld    t0, 0(s2)
  sd    s3, 0(s1)
  sd    s3, 0(s0)
  sd    s3, 0(s2)
  ecall
