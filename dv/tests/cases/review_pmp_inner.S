# ============================================================================
# review_pmp_inner.S : PMP guard entry inside a larger region
# ============================================================================
# spike-harts: 0

#include "jv_test.h"

#define REGION      0x10000000
#define GUARD       0x100001C0
#define PMP_GUARD   ((GUARD >> 2) | 0x7)
#define PMP_REGION  ((REGION >> 2) | 0x1FFFF)
#define PMP_CODE    ((0x80000000 >> 2) | 0x1FFFFFF)
#define CFG_GUARD   0x18
#define CFG_REGION  0x1B
#define CFG_CODE    0x1F

# Runs the user routine at \entry. It ends in ecall or a fault, and either
# brings the hart back to \back in M mode with mcause, mtval and mepc in
# s4, s5 and s6.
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

  .text
  .globl main
main:
  mv    s11, ra
  csrr  s10, mtvec
  la    t0, probe_trap
  csrw  mtvec, t0

  # Words in the region and in the guard, written from M mode
  li    s0, REGION
  li    s1, GUARD
  li    t0, 0x1111
  sd    t0, 0(s0)
  li    t0, 0x2222
  sd    t0, 0(s1)
  li    t0, 0x3333
  sd    t0, -8(s1)
  li    t0, 0x4444
  sd    t0, 64(s1)
  sd    zero, 8(s1)
  fence

  # Guard entry first, the region behind it, then the code
  li    t0, PMP_GUARD
  csrw  pmpaddr0, t0
  li    t0, PMP_REGION
  csrw  pmpaddr1, t0
  li    t0, PMP_CODE
  csrw  pmpaddr2, t0
  li    t0, (CFG_CODE << 16) | (CFG_REGION << 8) | CFG_GUARD
  csrw  pmpcfg0, t0

  # Region load passes, guard load faults
  li    s7, 0
  li    s8, 0
  user_probe user_load, 1f
1:
  expect s4, CAUSE_LOAD_ACCESS, 1
  expect s5, GUARD, 2
  la    t0, guard_load
  li    a0, 3
  bne   s6, t0, fail
  expect s7, 0x1111, 4
  expect s8, 0, 5

  # Store into the guard faults
  user_probe user_store, 2f
2:
  expect s4, CAUSE_STORE_ACCESS, 6
  expect s5, GUARD + 8, 7
  ld    t0, 8(s1)
  li    a0, 8
  bnez  t0, fail

  # Words on both sides of the guard are reachable
  user_probe user_edges, 3f
3:
  expect s4, CAUSE_USER_ECALL, 9
  expect s7, 0x3333, 10
  expect s8, 0x4444, 11

  csrw  pmpcfg0, zero
  csrw  mtvec, s10
  li    a0, 0
fail:
  mv    ra, s11
  ret

# ============================================================================
# Trap return to M mode
# ============================================================================
  .balign 4
probe_trap:
  csrr  s4, mcause
  csrr  s5, mtval
  csrr  s6, mepc
  jr    s9

# ============================================================================
# User routines
# ============================================================================
user_load:
  ld    s7, 0(s0)
guard_load:
  ld    s8, 0(s1)
  ecall

user_store:
  li    t0, 0x5555
  sd    t0, 8(s1)
  ecall

user_edges:
  ld    s7, -8(s1)
  ld    s8, 64(s1)
  ecall
