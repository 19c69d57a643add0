# ============================================================================
# vec_int_arith.S : Vector integer ALU at every SEW and LMUL
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# Operands v8 (vs2) and v16 (vs1), result in v24, scalar in a1, shift in a2
.macro alu_cfg sew, lmul
  vcfg  \sew, \lmul

  # Vector-vector, unmasked and masked
  .irp op, vadd, vsub, vminu, vmin, vmaxu, vmax, vand, vor, vxor, vsll, vsrl, vsra
    vopd  \op, vv, v24, v8, v16
    vopd  \op, vv, v24, v16, v8, v0.t
  .endr

  # Vector-scalar
  .irp op, vadd, vsub, vrsub, vminu, vmin, vmaxu, vmax, vand, vor, vxor
    vopd  \op, vx, v24, v8, a1
    vopd  \op, vx, v24, v16, a3, v0.t
  .endr
  .irp op, vsll, vsrl, vsra
    vopd  \op, vx, v24, v8, a2
    vopd  \op, vx, v24, v16, a1, v0.t
  .endr

  # Vector-immediate, shifts take the unsigned form
  .irp op, vadd, vrsub, vand, vor, vxor
    vopd  \op, vi, v24, v8, -11
    vopd  \op, vi, v24, v16, 15, v0.t
  .endr
  .irp op, vsll, vsrl, vsra
    vopd  \op, vi, v24, v8, 31
    vopd  \op, vi, v24, v16, 3, v0.t
  .endr

  # Merge, move, carry and borrow
  vmerge.vvm v24, v8, v16, v0
  vdump v24
  vmerge.vxm v24, v16, a1, v0
  vdump v24
  vmerge.vim v24, v8, -5, v0
  vdump v24
  vmv.v.v v24, v16
  vdump v24
  vmv.v.x v24, a3
  vdump v24
  vmv.v.i v24, 9
  vdump v24
  vadc.vvm v24, v8, v16, v0
  vdump v24
  vadc.vxm v24, v16, a1, v0
  vdump v24
  vadc.vim v24, v8, -1, v0
  vdump v24
  vsbc.vvm v24, v8, v16, v0
  vdump v24
  vsbc.vxm v24, v16, a3, v0
  vdump v24

  # Index
  vid.v v24
  vdump v24
  vid.v v24, v0.t
  vdump v24

  # Extension from a quarter, half or eighth of SEW
  .if \sew >= 16
    vzext.vf2 v24, v8
    vdump v24
    vsext.vf2 v24, v16, v0.t
    vdump v24
  .endif
  .if \sew >= 32
    vzext.vf4 v24, v16, v0.t
    vdump v24
    vsext.vf4 v24, v8
    vdump v24
  .endif
  .if \sew == 64
    vzext.vf8 v24, v8
    vdump v24
    vsext.vf8 v24, v16, v0.t
    vdump v24
  .endif
.endm

  .text
  .globl main
main:
  vload_operands
  li    a1, 0x8badf00ddeadbeef
  li    a2, 5
  li    a3, -77
  each_cfg alu_cfg

  # Full-length and tail-agnostic forms at LMUL 8
  vcfg  32, m8, 0, ta
  vadd.vv v24, v8, v16
  vdump v24
  vcfg  8, m8, 200, ta
  vsub.vv v24, v8, v16, v0.t
  vdump v24
  li    a0, 0
  ret

  vec_data 0x1234567
