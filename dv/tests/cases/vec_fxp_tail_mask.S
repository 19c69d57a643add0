# ============================================================================
# vec_fxp_tail_mask.S : Fixed-point instructions with tails and masks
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

# Second mask pattern, read into v0 at the start of every odd configuration
.macro fx_mask index
  .if (\index) % 2
    la    a4, fx_mask_alt
  .else
    la    a4, vec_mask
  .endif
  vsetivli t1, 4, e64, m1, tu, mu
  vle64.v v0, (a4)
.endm

# Every configuration runs tail and mask agnostic with its own vl, mask and
# rounding mode. vl steps through VLMAX - 1, about half of VLMAX, and 1.
.macro fx_cfg sew, lmul
  .set cfg_, cfg_ + 1
  fx_mask cfg_
  csrwi vxrm, cfg_ % 4
  .if cfg_ % 3 == 0
    vcfg  \sew, \lmul, 1, ta
  .elseif cfg_ % 3 == 1
    vcfg  \sew, \lmul, vlmax_ / 2 - 1, ta
  .else
    vcfg  \sew, \lmul, vlmax_ - 1, ta
  .endif

  .irp op, vsaddu, vsadd, vssubu, vssub
    fxop  \op, vv, v24, v8, v16, v0.t
    fxop  \op, vx, v24, v16, a3, v0.t
  .endr
  .irp op, vsaddu, vsadd
    fxop  \op, vi, v24, v16, -1, v0.t
    fxop  \op, vi, v24, v8, 7
  .endr
  .irp op, vaaddu, vaadd, vasubu, vasub
    fxop  \op, vv, v24, v16, v8, v0.t
    fxop  \op, vx, v24, v8, a1
  .endr
  .if \sew <= 32
    fxop  vsmul, vv, v24, v16, v16, v0.t
    fxop  vsmul, vx, v24, v8, a1, v0.t
  .endif
  .irp op, vssrl, vssra
    fxop  \op, vv, v24, v16, v8, v0.t
    fxop  \op, vx, v24, v8, a2, v0.t
    fxop  \op, vi, v24, v16, 7, v0.t
  .endr

  .if \sew <= 32
    .ifnc \lmul, m8
      .irp op, vnclipu, vnclip
        fxop  \op, wv, v4, v24, v8, v0.t, 1
        fxop  \op, wx, v4, v16, a2, v0.t, 1
        fxop  \op, wi, v4, v24, 9, v0.t, 1
      .endr
    .endif
  .endif
.endm

  .text
  .globl main
main:
  vload_operands
  li    a1, 0x8000000000000000
  li    a2, 37
  li    a3, 0x7ffffffffffffffe
  csrwi vxsat, 0
  .set cfg_, 0
  each_cfg fx_cfg
  .set cfg_, 1
  each_cfg fx_cfg
  li    a0, 0
  ret

  .data
  .balign 64
fx_mask_alt:
  .dword 0x00000000ffffffff, 0x8000000000000001, 0xaaaaaaaa55555555, 0x0000ffff0000ffff
  .text

  vec_data 0x5eed0016
