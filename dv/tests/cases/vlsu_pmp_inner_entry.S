# ============================================================================
# vlsu_pmp_inner_entry.S : PMP guard entry inside a strided vector load
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define REGION      0x10000000
#define GUARD       0x100001C0
#define PMP_GUARD   ((GUARD >> 2) | 0x7)
#define PMP_REGION  ((REGION >> 2) | 0x1FFFF)
#define PMP_CODE    ((0x80000000 >> 2) | 0x1FFFFFF)
#define CFG_GUARD   0x18
#define CFG_REGION  0x1B
#define CFG_CODE    0x1F

  .text
  .globl main
main:
  mv    s11, ra
  csrr  s10, mtvec
  la    t0, probe_trap
  csrw  mtvec, t0

  # Element i of the load reads word 16 i of the region
  li    s0, REGION
  li    t0, 16
  vsetvli t1, t0, e32, m1, tu, mu
  vid.v v1
  vadd.vi v1, v1, 1
  li    t2, 64
  vsse32.v v1, (s0), t2
  vmv.v.i v2, -1
  fence

  li    t0, PMP_GUARD
  csrw  pmpaddr0, t0
  li    t0, PMP_REGION
  csrw  pmpaddr1, t0
  li    t0, PMP_CODE
  csrw  pmpaddr2, t0
  li    t0, (CFG_CODE << 16) | (CFG_REGION << 8) | CFG_GUARD
  csrw  pmpcfg0, t0

  # U-mode strided load faults on element 7
  la    s9, 1f
  la    t0, user_load
  csrw  mepc, t0
  li    t0, 0x1800
  csrc  mstatus, t0
  mret
1:
  li    a0, 1
  li    t6, CAUSE_LOAD_ACCESS
  bne   s4, t6, fail
  li    a0, 2
  li    t6, GUARD
  bne   s5, t6, fail
  li    a0, 3
  la    t6, fault_load
  bne   s6, t6, fail
  li    a0, 4
  li    t6, 7
  bne   s7, t6, fail

  # Elements 0 to 6 loaded, 7 onward untouched
  csrw  vstart, zero
  li    t0, 16
  vsetvli t1, t0, e32, m1, tu, mu
  vdump v2, 1
  vmv.x.s t3, v2
  li    a0, 5
  li    t6, 1
  bne   t3, t6, fail
  vslidedown.vi v3, v2, 6
  vmv.x.s t3, v3
  li    a0, 6
  li    t6, 7
  bne   t3, t6, fail
  vslidedown.vi v3, v2, 7
  vmv.x.s t3, v3
  li    a0, 7
  li    t6, -1
  bne   t3, t6, fail

  csrw  pmpcfg0, zero
  csrw  mtvec, s10
  li    a0, 0
fail:
  mv    ra, s11
  ret

  .balign 4
probe_trap:
  csrr  s4, mcause
  csrr  s5, mtval
  csrr  s6, mepc
  csrr  s7, vstart
  jr    s9

user_load:
  li    t2, 64
fault_load:
  vlse32.v v2, (s0), t2
  ecall

  vec_data 0x5eed0010
