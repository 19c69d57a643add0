# ============================================================================
# vec_compare_mask.S : Compares, carries and mask instructions
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# Operands v8 and v16, mask results in v1 and v2, index result in v24
.macro mask_cfg sew, lmul
  vcfg  \sew, \lmul

  # Compares into a mask, unmasked and masked
  .irp op, vmseq, vmsne, vmsltu, vmslt, vmsleu, vmsle
    vopm  \op, vv, v1, v8, v16
    vopm  \op, vv, v1, v16, v8, v0.t
    vopm  \op, vx, v1, v8, a1, v0.t
    vopm  \op, vx, v1, v16, a3
  .endr
  .irp op, vmseq, vmsne, vmsleu, vmsle, vmsgtu, vmsgt
    vopm  \op, vi, v1, v8, -4
    vopm  \op, vi, v1, v16, 7, v0.t
  .endr
  .irp op, vmsgtu, vmsgt
    vopm  \op, vx, v1, v8, a3
    vopm  \op, vx, v1, v16, a1, v0.t
  .endr

  # Carry and borrow out
  vopm  vmadc, vvm, v1, v8, v16, v0
  vopm  vmadc, vv, v1, v16, v8
  vopm  vmadc, vxm, v1, v8, a1, v0
  vopm  vmadc, vx, v1, v8, a3
  vopm  vmadc, vim, v1, v16, -1, v0
  vopm  vmadc, vi, v1, v16, 5
  vopm  vmsbc, vvm, v1, v8, v16, v0
  vopm  vmsbc, vv, v1, v16, v8
  vopm  vmsbc, vxm, v1, v16, a3, v0
  vopm  vmsbc, vx, v1, v8, a1

  # Mask logic on v1 and v0
  vmslt.vv v1, v8, v16
  .irp op, vmand, vmnand, vmandn, vmxor, vmor, vmnor, vmorn, vmxnor
    vopm  \op, mm, v2, v1, v0
  .endr

  # Population, first set, set-before and index
  vcpop.m a4, v1
  vcpop.m a4, v1, v0.t
  vfirst.m a4, v1
  vfirst.m a4, v2, v0.t
  vmsbf.m v2, v1
  vdump v2, 1
  vmsbf.m v2, v1, v0.t
  vdump v2, 1
  vmsif.m v2, v1
  vdump v2, 1
  vmsif.m v2, v1, v0.t
  vdump v2, 1
  vmsof.m v2, v1
  vdump v2, 1
  vmsof.m v2, v1, v0.t
  vdump v2, 1
  viota.m v24, v1
  vdump v24
  viota.m v24, v2, v0.t
  vdump v24
.endm

  .text
  .globl main
main:
  vload_operands
  li    a1, 0x0102030405060708
  li    a3, -2
  each_cfg mask_cfg

  # A compare with no element set, then vfirst of it
  vcfg  32, m1, 0
  vmsne.vv v1, v8, v8
  vfirst.m a4, v1
  vcpop.m a4, v1
  li    a0, 0
  ret

  vec_data 0x5eed0003
