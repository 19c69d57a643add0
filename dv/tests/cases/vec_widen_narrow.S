# ============================================================================
# vec_widen_narrow.S : Widening and narrowing integer instructions
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# Narrow operands v8 (vs2) and v12 (vs1), wide result v16, wide source v24,
# narrow result v4
.macro widen_cfg sew, lmul
  .if \sew <= 32
    vcfg  \sew, \lmul
    .set wide_, nregs_ * 2

    # Add and subtract, narrow and wide second operand
    .irp op, vwaddu, vwadd, vwsubu, vwsub
      vop   \op, vv, v16, v8, v12
      vdump v16, wide_
      vop   \op, vx, v16, v12, a1, v0.t
      vdump v16, wide_
      vop   \op, wv, v16, v24, v8, v0.t
      vdump v16, wide_
      vop   \op, wx, v16, v24, a3
      vdump v16, wide_
    .endr

    # Multiply
    .irp op, vwmul, vwmulu, vwmulsu
      vop   \op, vv, v16, v8, v12, v0.t
      vdump v16, wide_
      vop   \op, vx, v16, v12, a1
      vdump v16, wide_
    .endr

    # Multiply-add into the wide accumulator
    .irp op, vwmacc, vwmaccu, vwmaccsu
      vop   \op, vv, v16, v12, v8
      vdump v16, wide_
      vop   \op, vx, v16, a3, v8, v0.t
      vdump v16, wide_
    .endr
    vop   vwmaccus, vx, v16, a1, v12
    vdump v16, wide_
    vop   vwmaccus, vx, v16, a3, v8, v0.t
    vdump v16, wide_

    # Narrowing shifts
    .irp op, vnsrl, vnsra
      vop   \op, wv, v4, v24, v8
      vdump v4
      vop   \op, wx, v4, v24, a2, v0.t
      vdump v4
      vop   \op, wi, v4, v24, 17
      vdump v4
      vop   \op, wi, v4, v24, 0, v0.t
      vdump v4
    .endr
  .endif
.endm

  .text
  .globl main
main:
  vload_operands
  li    a1, 0x7edcba9876543201
  li    a2, 9
  li    a3, -3
  each_cfg widen_cfg, m4
  li    a0, 0
  ret

  vec_data 0x5eed0002
