# ============================================================================
# top_vec_eew_reinterpret.S : Register written at e8 and read at e32
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

  .text
  .globl main
main:
  # Bytes 0 to 31 into v1 at e8
  la    t1, bytes
  li    t0, 32
  vsetvli t2, t0, e8, m1, tu, mu
  vle8.v v1, (t1)

  # Read back at e32 and e64
  li    t0, 8
  vsetvli t2, t0, e32, m1, tu, mu
  vadd.vi v2, v1, 0
  vmv.x.s t3, v2
  li    t6, 0x03020100
  li    a0, 1
  bne   t3, t6, fail
  vslidedown.vi v3, v2, 7
  vmv.x.s t3, v3
  li    t6, 0x1f1e1d1c
  li    a0, 2
  bne   t3, t6, fail
  vdump v2, 1
  li    t0, 4
  vsetvli t2, t0, e64, m1, tu, mu
  vadd.vi v4, v1, 1
  vmv.x.s t3, v4
  li    t6, 0x0706050403020101
  li    a0, 3
  bne   t3, t6, fail

  # A masked e16 write over part of an e8 register keeps the other bytes
  li    t0, 32
  vsetvli t2, t0, e8, m1, tu, mu
  vle8.v v5, (t1)
  li    t0, 16
  vsetvli t2, t0, e16, m1, tu, mu
  li    t6, 0x5555
  vmv.s.x v0, t6
  vand.vi v5, v5, 0, v0.t
  vdump v5, 1
  li    t0, 4
  vsetvli t2, t0, e64, m1, tu, mu
  vmv.x.s t3, v5
  li    t6, 0x0706000003020000
  li    a0, 4
  bne   t3, t6, fail
  li    a0, 0
fail:
  ret

  .data
  .balign 64
bytes:
  .byte 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
  .byte 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
