# ============================================================================
# vec_divide.S : Vector divide and remainder with zero and overflow
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# Dividends v8, divisors v16 (zero and minus one planted by the table),
# result v24
.macro div_cfg sew, lmul
  vcfg  \sew, \lmul
  .irp op, vdivu, vdiv, vremu, vrem
    vopd  \op, vv, v24, v8, v16
    vopd  \op, vv, v24, v16, v8, v0.t
    vopd  \op, vx, v24, v8, a1
    vopd  \op, vx, v24, v8, zero, v0.t
    vopd  \op, vx, v24, v8, a3
  .endr
.endm

  .text
  .globl main
main:
  vload_operands
  li    a1, 0x13579bdf2468ace1
  li    a3, -1
  each_cfg div_cfg
  li    a0, 0
  ret

  vec_data 0x5eed0005
