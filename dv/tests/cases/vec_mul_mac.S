# ============================================================================
# vec_mul_mac.S : Vector multiply and multiply-add
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# Operands v8 and v16, result and accumulator v24. The high-half multiplies
# are not part of Zve64x at SEW 64.
.macro mul_cfg sew, lmul
  vcfg  \sew, \lmul

  vopd  vmul, vv, v24, v8, v16
  vopd  vmul, vv, v24, v16, v8, v0.t
  vopd  vmul, vx, v24, v8, a1
  vopd  vmul, vx, v24, v16, a3, v0.t
  .if \sew <= 32
    .irp op, vmulh, vmulhu, vmulhsu
      vopd  \op, vv, v24, v8, v16
      vopd  \op, vv, v24, v16, v8, v0.t
      vopd  \op, vx, v24, v8, a3
      vopd  \op, vx, v24, v16, a1, v0.t
    .endr
  .endif

  # Multiply-add forms take vd, vs1 or rs1, vs2
  .irp op, vmacc, vnmsac, vmadd, vnmsub
    vopd  \op, vv, v24, v16, v8
    vopd  \op, vv, v24, v8, v16, v0.t
    vopd  \op, vx, v24, a1, v8, v0.t
    vopd  \op, vx, v24, a3, v16
  .endr
.endm

  .text
  .globl main
main:
  vload_operands
  li    a1, 0x8000000000000001
  li    a3, -12345
  each_cfg mul_cfg
  li    a0, 0
  ret

  vec_data 0x5eed0004
