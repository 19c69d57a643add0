# ============================================================================
# top_vec_scalar_order.S : Vector and scalar order to one address
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define TCM_WORDS   0x00015000
#define SMEM_WORDS  0x10006000
#define SLOW_BASE   0x80080000

# A store waiting on a chained multiply, then a younger load of the same
# words, which must see the stored values
.macro store_then_load base, code
  li    a0, \base
  li    t0, 8
  vsetvli t1, t0, e32, m1, tu, mu
  vmv.v.i v1, 0
  vse32.v v1, (a0)
  li    t0, 64
  vsetvli t1, t0, e32, m8, tu, mu
  vmul.vv v24, v8, v16
  vmul.vv v24, v24, v24
  li    t0, 8
  vsetvli t1, t0, e32, m1, tu, mu
  vmul.vv v1, v24, v24
  vse32.v v1, (a0)
  vle32.v v4, (a0)
  vmsne.vv v2, v4, v1
  vcpop.m t3, v2
  li    a0, \code
  bnez  t3, fail
.endm

# A load behind a slow strided load, then a younger scalar load and store of
# the same word
.macro load_then_scalar base, code
  li    a0, \base
  li    t0, 64
  vsetvli t1, t0, e32, m8, tu, mu
  li    t2, 256
  vlse32.v v24, (a2), t2
  li    t0, 1
  vsetvli t1, t0, e32, m1, tu, mu
  vle32.v v5, (a0)
  li    t6, 0x777
  sw    t6, 0(a0)
  vmv.x.s t3, v5
  lw    t4, 0(a0)
  li    a0, \code
  beq   t3, t4, fail
  bne   t4, t6, fail
.endm

# A scalar store, then a vector load of the same word
.macro scalar_then_load base, code
  li    a0, \base
  li    t6, 0x4321
  sw    t6, 4(a0)
  li    t0, 2
  vsetvli t1, t0, e32, m1, tu, mu
  vle32.v v6, (a0)
  vslidedown.vi v7, v6, 1
  vmv.x.s t3, v7
  li    a0, \code
  bne   t3, t6, fail
.endm

  .text
  .globl main
main:
  vload_operands
  li    a2, SLOW_BASE
  store_then_load TCM_WORDS, 1
  store_then_load SMEM_WORDS, 2
  load_then_scalar TCM_WORDS, 3
  load_then_scalar SMEM_WORDS, 4
  scalar_then_load TCM_WORDS, 5
  scalar_then_load SMEM_WORDS, 6
  li    a0, 0
fail:
  ret

  vec_data 0x5eed0013
