# ============================================================================
# top_vec_store_after_load.S : Store to a TCM address a queued load reads
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define SLOW_BASE   0x10004000
#define TCM_AREA    0x00015000

  .text
  .globl main
main:
  li    a0, TCM_AREA
  li    a1, SLOW_BASE
  li    t0, 8
  vsetvli t1, t0, e32, m1, tu, mu
  vid.v v16
  vadd.vi v16, v16, 7
  vid.v v20
  vse32.v v20, (a0)
  fence

  # The strided load from shared memory holds the load group while the TCM
  # load waits behind it and the store to the same words is ready at once
  li    t2, 512
  li    s1, 0
  li    s2, 4

  # The shared memory is not reset, so the words the strided load reads are
  # cleared first to match the reference model
  mv    t3, a1
  li    t4, 64
2:
  sw    zero, 0(t3)
  add   t3, t3, t2
  addi  t4, t4, -1
  bnez  t4, 2b
  fence

1:
  li    t0, 64
  vsetvli t1, t0, e32, m8, tu, mu
  vlse32.v v24, (a1), t2
  li    t0, 8
  vsetvli t1, t0, e32, m1, tu, mu
  vle32.v v8, (a0)
  vse32.v v16, (a0)

  # v8 holds the old words, memory the new ones
  vmsne.vv v1, v8, v20
  vcpop.m t3, v1
  li    a0, 1
  bnez  t3, fail
  li    a0, TCM_AREA
  lw    t3, 28(a0)
  li    t6, 14
  li    a0, 2
  bne   t3, t6, fail
  li    a0, TCM_AREA
  vse32.v v20, (a0)
  addi  s1, s1, 1
  bne   s1, s2, 1b

  # The same against an older store to the address a younger load reads
  vse32.v v16, (a0)
  vle32.v v9, (a0)
  vmsne.vv v1, v9, v16
  vcpop.m t3, v1
  li    a0, 3
  bnez  t3, fail
  li    a0, 0
fail:
  ret
