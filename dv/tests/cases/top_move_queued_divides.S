# ============================================================================
# top_move_queued_divides.S : Blocks of queued divides at LMUL 8
# ============================================================================
# march: zve64x

#include "vec_test.h"

#define ROLES       (JV_HOST_ARGS + 0x400)
#define C_STOP      8
#define C_PROGRESS  16
#define DIVIDES     6

# Progress is odd while a block is being dispatched and even once its last
# divide is in the queue. The scalar read of the last quotient then waits
# for the whole block.
  .text
  .globl main
main:
  csrr  t0, mhartid
  slli  t0, t0, 6
  li    s0, ROLES
  add   s0, s0, t0
  vload_operands
  vsetvli t0, zero, e64, m8, tu, mu
  vor.vi v16, v16, 1
  li    s1, 0
1:
  addi  s1, s1, 1
  sd    s1, C_PROGRESS(s0)
  .rept DIVIDES / 2
    vdivu.vv v0, v8, v16
    vdivu.vv v24, v8, v16
  .endr
  addi  s1, s1, 1
  sd    s1, C_PROGRESS(s0)
  vmv.x.s t3, v24
  ld    t0, C_STOP(s0)
  beqz  t0, 1b
  fence
  li    a0, 0
  ret

  vec_data 0x5eed0106
