# ============================================================================
# top_vec_load_behind_stores.S : TCM load into a queued DRAM store's data
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define TCM_SRC     0x00012000
#define DRAM_FILL   0x80100000
#define DRAM_DATA   0x80140000
#define FILL_STRIDE 64

# Sixteen strided DRAM stores, one request each, hold every remote request.
# The store of \data then waits for a request slot while the younger TCM load
# rewrites \data, and the store must still send the old value.
.macro store_behind_fill data, copy, ofs, code
  li    t0, 16
  vsetvli t1, t0, e64, m4, tu, mu
  li    t2, FILL_STRIDE
  li    a1, DRAM_FILL + \ofs
  vsse64.v v16, (a1), t2
  li    t0, 4
  vsetvli t1, t0, e64, m1, tu, mu
  vmv1r.v \copy, \data
  li    a1, DRAM_DATA + \ofs
  vse64.v \data, (a1)
  vle64.v \data, (s1)
  fence

  # Stored words against the copy, the loaded register against the source
  vle64.v v4, (a1)
  vmsne.vv v2, v4, \copy
  vcpop.m t3, v2
  li    a0, \code
  bnez  t3, fail
  vle64.v v5, (s1)
  vmsne.vv v2, v5, \data
  vcpop.m t3, v2
  li    a0, \code + 1
  bnez  t3, fail
.endm

  .text
  .globl main
main:
  vload_operands
  li    s1, TCM_SRC
  li    t0, 4
  vsetvli t1, t0, e64, m1, tu, mu
  vse64.v v28, (s1)
  fence

  store_behind_fill v8, v1, 0x0000, 2
  store_behind_fill v9, v3, 0x0040, 4
  store_behind_fill v12, v6, 0x0080, 6
  store_behind_fill v15, v7, 0x00c0, 8

  # Loads behind the stores keep going as request slots free
  li    t0, 16
  vsetvli t1, t0, e64, m4, tu, mu
  li    t2, FILL_STRIDE
  li    a1, DRAM_FILL + 0x2000
  vsse64.v v24, (a1), t2
  vlse64.v v20, (a1), t2
  vmsne.vv v2, v20, v24
  vcpop.m t3, v2
  li    a0, 10
  bnez  t3, fail
  li    a0, 0
fail:
  ret

  vec_data 0x5eed0101
