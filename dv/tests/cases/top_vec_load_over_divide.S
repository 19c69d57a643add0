# ============================================================================
# top_vec_load_over_divide.S : Loads into registers a running divide reads
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define TCM_SRC     0x00012000

# A divide at LMUL 8 reads \vs2 and \vs1 element group by element group
# for hundreds of cycles. The TCM load into \target, a register of one of
# the sources, must wait until the divide has read it.
.macro load_over_divide op, vd, vs2, vs1, target, code
  vload_operands
  li    t0, 32
  vsetvli t1, t0, e64, m8, tu, mu
  \op\().vv \vd, \vs2, \vs1
  li    t0, 4
  vsetvli t1, t0, e64, m1, tu, mu
  vle64.v \target, (s1)
  vdump \target, 1
  li    t0, 32
  vsetvli t1, t0, e64, m8, tu, mu
  vdump \vd, 8
.endm

  .text
  .globl main
main:
  li    s1, TCM_SRC
  li    t0, 4
  vsetvli t1, t0, e64, m1, tu, mu
  vmv.v.i v1, -3
  vse64.v v1, (s1)
  fence

  load_over_divide vdivu, v0, v8, v16, v8, 1
  load_over_divide vdivu, v0, v8, v16, v15, 2
  load_over_divide vremu, v0, v8, v16, v16, 3
  load_over_divide vdivu, v0, v8, v16, v23, 4
  load_over_divide vdivu, v24, v8, v16, v11, 5

  # Several divides queued, the load behind all of them
  vload_operands
  li    t0, 32
  vsetvli t1, t0, e64, m8, tu, mu
  vdivu.vv v24, v8, v16
  vdivu.vv v0, v16, v8
  vremu.vv v24, v24, v8
  li    t0, 4
  vsetvli t1, t0, e64, m1, tu, mu
  vle64.v v8, (s1)
  vle64.v v17, (s1)
  vdump v8, 1
  vdump v17, 1
  li    t0, 32
  vsetvli t1, t0, e64, m8, tu, mu
  vdump v24, 8
  vdump v0, 8
  li    a0, 0
  ret

  vec_data 0x5eed0102
