# ============================================================================
# vec_fixed_point.S : Fixed-point instructions in every rounding mode
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# One fixed-point instruction, its result and vxsat
.macro fxop op, form, vd, vs2, src, mask, n=nregs_
  vop   \op, \form, \vd, \vs2, \src, \mask
  vsat_read
  vdump \vd, \n
.endm

# Operands v8 and v16, result v24, wide source v24 and narrow result v4 for
# the clips. vsmul is not part of Zve64x at SEW 64.
.macro fx_cfg sew, lmul
  vcfg  \sew, \lmul
  .irp op, vsaddu, vsadd, vssubu, vssub, vaaddu, vaadd, vasubu, vasub
    fxop  \op, vv, v24, v8, v16
    fxop  \op, vv, v24, v16, v8, v0.t
    fxop  \op, vx, v24, v8, a1, v0.t
    fxop  \op, vx, v24, v16, a3
  .endr
  .irp op, vsaddu, vsadd
    fxop  \op, vi, v24, v8, -16
    fxop  \op, vi, v24, v16, 15, v0.t
  .endr
  .if \sew <= 32
    fxop  vsmul, vv, v24, v8, v16
    fxop  vsmul, vv, v24, v8, v8, v0.t
    fxop  vsmul, vx, v24, v16, a1
    fxop  vsmul, vx, v24, v8, a3, v0.t
  .endif
  .irp op, vssrl, vssra
    fxop  \op, vv, v24, v8, v16
    fxop  \op, vx, v24, v16, a2, v0.t
    fxop  \op, vi, v24, v8, 1
    fxop  \op, vi, v24, v16, 31, v0.t
  .endr

  # Clips from the wide group in v24 back to SEW
  .if \sew <= 32
    .ifnc \lmul, m8
      .irp op, vnclipu, vnclip
        fxop  \op, wv, v4, v24, v8, , 1
        fxop  \op, wx, v4, v24, a2, v0.t, 1
        fxop  \op, wi, v4, v24, 0, , 1
        fxop  \op, wi, v4, v24, 3, v0.t, 1
      .endr
    .endif
  .endif
.endm

  .text
  .globl main
main:
  vload_operands
  li    a1, 0x7fffffff80000001
  li    a2, 3
  li    a3, -5
  csrwi vxsat, 0
  .irp mode, 0, 1, 2, 3
    csrwi vxrm, \mode
    each_cfg fx_cfg
    vload_operands
  .endr
  li    a0, 0
  ret

  vec_data 0x5eed0006
