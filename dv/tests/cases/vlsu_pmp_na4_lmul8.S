# ============================================================================
# vlsu_pmp_na4_lmul8.S : NA4 PMP entry inside an LMUL 8 unit-stride load
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define REGION      0x10000000
#define BASE        0x10000400
#define GUARD       (BASE + 100)
#define PMP_GUARD   (GUARD >> 2)
#define PMP_REGION  ((REGION >> 2) | 0x1FFFF)
#define PMP_CODE    ((0x80000000 >> 2) | 0x1FFFFFF)
#define CFG_GUARD   0x10
#define CFG_REGION  0x1B
#define CFG_CODE    0x1F

  .text
  .globl main
main:
  mv    s11, ra
  csrr  s10, mtvec
  la    t0, probe_trap
  csrw  mtvec, t0

  # Word i of the area holds i + 1
  li    s0, BASE
  li    t0, 64
  vsetvli t1, t0, e32, m8, tu, mu
  vid.v v8
  vadd.vi v8, v8, 1
  vse32.v v8, (s0)
  vmv.v.i v16, -1
  fence

  li    t0, PMP_GUARD
  csrw  pmpaddr0, t0
  li    t0, PMP_REGION
  csrw  pmpaddr1, t0
  li    t0, PMP_CODE
  csrw  pmpaddr2, t0
  li    t0, (CFG_CODE << 16) | (CFG_REGION << 8) | CFG_GUARD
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
  li    t6, 25
  bne   s7, t6, fail

  # Elements 0 to 24 loaded, the rest untouched
  csrw  vstart, zero
  li    t0, 64
  vsetvli t1, t0, e32, m8, tu, mu
  vdump v16, 8
  li    t0, 25
  vsetvli t1, t0, e32, m8, tu, mu
  vmsne.vv v1, v16, v8
  vcpop.m t3, v1
  li    a0, 4
  bnez  t3, fail
  li    t0, 64
  vsetvli t1, t0, e32, m8, tu, mu
  vmseq.vi v1, v16, -1
  vcpop.m t3, v1
  li    a0, 5
  li    t6, 39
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
  vle32.v v16, (s0)
  ecall

  vec_data 0x5eed0011
