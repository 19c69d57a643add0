# ============================================================================
# vec_fxp_csr.S : vxrm, vxsat and vcsr reads and writes
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# Reads the three fixed-point CSRs into t4, t5 and t6
.macro fx_csrs
  csrr  t4, vxsat
  csrr  t5, vxrm
  csrr  t6, vcsr
.endm

  .text
  .globl main
main:
  vload_operands

  # CSR fields, written whole and through the combined vcsr
  li    t0, -1
  csrw  vxrm, t0
  fx_csrs
  csrw  vxsat, t0
  fx_csrs
  csrwi vcsr, 0
  fx_csrs
  csrwi vcsr, 5
  fx_csrs
  csrrwi t1, vcsr, 2
  fx_csrs
  csrrsi t1, vxsat, 1
  fx_csrs
  csrrci t1, vcsr, 1
  fx_csrs
  csrrwi t1, vxrm, 1
  csrrci t1, vxrm, 1
  fx_csrs
  csrrsi t1, vxrm, 3
  csrrc t1, vcsr, t0
  fx_csrs

  # Rounding mode changed between back-to-back averaging adds
  li    a0, 32
  vsetvli t0, a0, e8, m1, tu, mu
  csrwi vxrm, 0
  vaadd.vv v1, v8, v9
  csrwi vxrm, 1
  vaadd.vv v2, v8, v9
  csrwi vxrm, 2
  vaadd.vv v3, v8, v9
  csrwi vxrm, 3
  vaadd.vv v4, v8, v9
  csrwi vcsr, 2
  vasubu.vv v5, v8, v9
  csrwi vcsr, 6
  vssra.vi v6, v8, 3
  fx_csrs
  .irp reg, v1, v2, v3, v4, v5, v6
    vdump \reg, 1
  .endr

  # vxsat is sticky: a saturating add, then adds that do not saturate
  csrwi vcsr, 0
  li    a1, 0x7f
  vsetvli t0, a0, e8, m1, tu, mu
  vmv.v.x v10, a1
  vsadd.vv v11, v10, v10
  vsadd.vi v12, v11, -1
  vaadd.vv v13, v10, v10
  fx_csrs
  vdump v11, 1
  vdump v12, 1

  # A write of zero between two saturating instructions
  vsadd.vv v11, v10, v10
  csrwi vxsat, 0
  fx_csrs
  vssubu.vv v11, v8, v10
  csrr  t4, vxsat
  vdump v11, 1

  # No active element saturates: vxsat stays clear
  csrwi vxsat, 0
  li    a1, 1
  vmv.v.x v10, a1
  vmseq.vi v0, v10, 2
  vsadd.vv v11, v8, v8, v0.t
  fx_csrs
  vdump v11, 1

  # Saturation in a masked-off element and in the tail is not reported
  li    a1, 0x7f
  vmv.v.x v10, a1
  li    a1, 16
  vsetvli t0, a1, e8, m1, tu, mu
  vsadd.vi v11, v10, 1, v0.t
  fx_csrs
  vsetvli t0, a0, e8, m1, tu, mu
  vsadd.vi v11, v10, 1
  fx_csrs
  vdump v11, 1

  # vl of zero writes nothing and leaves vxsat alone
  csrwi vcsr, 0
  li    a1, 0
  vsetvli t0, a1, e16, m1, tu, mu
  vsadd.vv v11, v10, v10
  fx_csrs
  li    a1, 32
  vsetvli t0, a1, e8, m1, tu, mu
  vdump v11, 1

  # Saturation at every SEW, vxsat read after each
  li    a3, -2
  .irp sew, 8, 16, 32, 64
    vcfg  \sew, m1, 0
    vmv.v.i v10, -1
    vsrl.vi v10, v10, 1
    vsadd.vi v11, v10, 1
    csrr  t4, vxsat
    csrwi vxsat, 0
    vssub.vx v11, v10, a3
    csrr  t4, vxsat
    csrwi vxsat, 0
    vssubu.vv v11, v0, v10
    csrr  t4, vxsat
    csrwi vxsat, 0
  .endr

  li    a0, 0
  ret

  vec_data 0x5eed0017
