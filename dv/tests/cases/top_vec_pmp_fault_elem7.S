# ============================================================================
# top_vec_pmp_fault_elem7.S : Precise PMP fault on element 7, then restart
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define BASE        0x00014000
#define STRIDE      24
#define GUARD       (BASE + 7 * STRIDE)
#define PMP_GUARD   (GUARD >> 2)
#define PMP_TCM     ((0x00010000 >> 2) | 0x1FFF)
#define PMP_CODE    ((0x80000000 >> 2) | 0x1FFFFFF)
#define CFG_GUARD   0x10
#define CFG_TCM     0x1B
#define CFG_CODE    0x1F

  .text
  .globl main
main:
  mv    s11, ra
  csrr  s10, mtvec
  la    t0, probe_trap
  csrw  mtvec, t0

  # Element i reads 100 + i
  li    s0, BASE
  li    t0, 12
  vsetvli t1, t0, e32, m1, tu, mu
  vid.v v1
  vadd.vi v1, v1, 10
  vadd.vi v1, v1, 15
  vsll.vi v1, v1, 2
  li    t2, STRIDE
  vsse32.v v1, (s0), t2
  vmv.v.i v2, -2
  fence

  # NA4 guard on element 7 in front of the TCM region
  li    t0, PMP_GUARD
  csrw  pmpaddr0, t0
  li    t0, PMP_TCM
  csrw  pmpaddr1, t0
  li    t0, PMP_CODE
  csrw  pmpaddr2, t0
  li    t0, (CFG_CODE << 16) | (CFG_TCM << 8) | CFG_GUARD
  csrw  pmpcfg0, t0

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

  # Elements 0 to 6 written, 7 to 11 untouched
  csrw  vstart, zero
  li    t0, 12
  vsetvli t1, t0, e32, m1, tu, mu
  vdump v2, 1
  vmseq.vv v3, v2, v1
  vcpop.m t3, v3
  li    a0, 5
  li    t6, 7
  bne   t3, t6, fail
  vfirst.m t3, v3
  li    a0, 6
  bnez  t3, fail

  # The guard opens and the load resumes at element 7
  li    t0, (CFG_CODE << 16) | (CFG_TCM << 8) | CFG_TCM
  csrw  pmpcfg0, t0
  csrwi vstart, 7
  li    t2, STRIDE
  vlse32.v v2, (s0), t2
  vdump v2, 1
  vmsne.vv v3, v2, v1
  vcpop.m t3, v3
  li    a0, 7
  bnez  t3, fail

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
  li    t2, STRIDE
fault_load:
  vlse32.v v2, (s0), t2
  ecall

  vec_data 0x5eed0012
