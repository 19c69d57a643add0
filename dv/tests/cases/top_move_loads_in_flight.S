# ============================================================================
# top_move_loads_in_flight.S : Independent one-request vector loads
# ============================================================================
# march: zve64x

#include "vec_test.h"

#define ROLES       (JV_HOST_ARGS + 0x400)
#define C_STOP      8
#define C_PROGRESS  16
#define SMEM_BASE   0x10010000

# Sixteen loads of 64 aligned bytes each, one remote request per load, into
# sixteen different register groups, so no load waits on another
  .text
  .globl main
main:
  csrr  t0, mhartid
  slli  t1, t0, 6
  li    s0, ROLES
  add   s0, s0, t1
  slli  t1, t0, 12
  li    s2, SMEM_BASE
  add   s2, s2, t1
  vsetivli t0, 8, e64, m2, tu, mu
  li    s1, 0
1:
  .irp reg, 0, 2, 4, 6, 8, 10, 12, 14, 16, 18, 20, 22, 24, 26, 28, 30
    vle64.v v\reg, (s2)
    addi  s2, s2, 64
  .endr
  addi  s2, s2, -1024
  addi  s1, s1, 1
  sd    s1, C_PROGRESS(s0)
  ld    t0, C_STOP(s0)
  beqz  t0, 1b
  fence
  li    a0, 0
  ret
