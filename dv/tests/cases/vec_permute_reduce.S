# ============================================================================
# vec_permute_reduce.S : Slides, gathers, compress, reductions and moves
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# Sources v8 and v16, group result v24, single-register results v1 and v2.
# Gather indices are taken from v16 after masking to twice VLMAX, so half of
# them point past the end.
.macro perm_cfg sew, lmul
  vcfg  \sew, \lmul

  # Slides
  vopd  vslideup, vx, v24, v8, a2
  vopd  vslideup, vi, v24, v16, 3, v0.t
  vopd  vslidedown, vx, v24, v8, a2, v0.t
  vopd  vslidedown, vi, v24, v16, 1
  vopd  vslidedown, vx, v24, v8, a1
  vopd  vslide1up, vx, v24, v8, a3
  vopd  vslide1up, vx, v24, v16, a1, v0.t
  vopd  vslide1down, vx, v24, v8, a1
  vopd  vslide1down, vx, v24, v16, a3, v0.t

  # Gathers
  li    t2, vlmax_ * 2 - 1
  vand.vx v16, v16, t2
  vopd  vrgather, vv, v24, v8, v16
  vopd  vrgather, vv, v24, v8, v16, v0.t
  vopd  vrgather, vx, v24, v8, a2
  vopd  vrgather, vx, v24, v8, a1, v0.t
  vopd  vrgather, vi, v24, v8, 2
  .if \sew > 8
    vopd  vrgatherei16, vv, v24, v8, v16, v0.t
  .else
    .ifnc \lmul, m8
      vopd  vrgatherei16, vv, v24, v8, v16
    .endif
  .endif
  vcompress.vm v24, v8, v0
  vdump v24

  # Reductions into element 0 of v1
  .irp op, vredsum, vredand, vredor, vredxor, vredminu, vredmin, vredmaxu, vredmax
    vopm  \op, vs, v1, v8, v16
    vopm  \op, vs, v1, v16, v8, v0.t
  .endr
  .if \sew <= 32
    vopm  vwredsumu, vs, v2, v8, v16
    vopm  vwredsum, vs, v2, v16, v8, v0.t
  .endif

  # Scalar moves and whole-register copies
  vmv.x.s a4, v8
  vmv.x.s a4, v24
  vmv.s.x v24, a3
  vdump v24
  vmv1r.v v1, v8
  vdump v1, 1
  vmv2r.v v2, v16
  vdump v2, 2
  vmv4r.v v4, v8
  vdump v4, 4
  vmv8r.v v24, v16
  vdump v24, 8
  vload_operands
.endm

  .text
  .globl main
main:
  vload_operands
  li    a1, 0x1234
  li    a2, 5
  li    a3, -9
  each_cfg perm_cfg
  li    a0, 0
  ret

  vec_data 0x5eed0007
