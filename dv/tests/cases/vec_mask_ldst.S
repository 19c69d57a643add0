# ============================================================================
# vec_mask_ldst.S : Mask loads and stores at every SEW and LMUL
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define SRC_TCM    0x00012000
#define DST_TCM    0x00013000
#define SRC_SMEM   0x10001000
#define DST_SMEM   0x10002000
#define SRC_DRAM   0x80200000
#define DST_DRAM   0x80201000

# 2 KiB of operand bytes at \base
.macro fill base
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  li    a5, \base
  .irp reg, v8, v16, v24, v8, v16, v24, v8, v16
    vse8.v \reg, (a5)
    addi  a5, a5, 256
  .endr
.endm

.macro pick reg, where, tcm, smem, dram, offset
  .if \where == 0
    addi  \reg, \tcm, \offset
  .elseif \where == 1
    addi  \reg, \smem, \offset
  .else
    addi  \reg, \dram, \offset
  .endif
.endm

# ============================================================================
# One configuration
# ============================================================================
# vl of VLMAX less 0, 1, 3 or 7 gives mask lengths that end inside a byte
# and on a byte boundary. Each case takes the next memory, byte offset and
# vstart (in bytes). A loaded v0 masks an add, and a compare result is
# stored, so masks of the memory, element and mask layouts are stored and
# loaded. Stored bytes are read back into v24.
.set case_, 0

.macro mask_cfg sew, lmul
  .set case_, case_ + 1
  .set near_, case_ % 3
  .set far_, (case_ + 1) % 3
  .set offset_, (case_ * 7) % 64
  .set start_, case_ % 3
  .set trim_, 0
  .if case_ % 4 == 1
    .set trim_, 1
  .elseif case_ % 4 == 2
    .set trim_, 3
  .elseif case_ % 4 == 3
    .set trim_, 7
  .endif
  .if case_ % 2
    vcfg  \sew, \lmul, trim_, ta
  .else
    vcfg  \sew, \lmul, trim_
  .endif

  # Loads
  pick  a1, near_, s2, s3, s4, offset_
  csrwi vstart, start_
  vlm.v v1, (a1)
  pick  a1, far_, s2, s3, s4, 64 - offset_
  vlm.v v0, (a1)
  vadd.vv v24, v8, v16, v0.t

  # Stores of a loaded, a compared and an element-layout register
  pick  a2, near_, s5, s6, s7, offset_
  csrwi vstart, start_
  vsm.v v1, (a2)
  vmslt.vv v2, v8, v16
  pick  a3, far_, s5, s6, s7, 64 - offset_
  vsm.v v2, (a3)
  addi  a4, a3, 32
  vsm.v v24, (a4)

  li    t0, 64
  vsetvli t1, t0, e8, m2, tu, mu
  vle8.v v24, (a2)
  vle8.v v24, (a3)
  vload_operands
.endm

  .text
  .globl main
main:
  vload_operands
  fill  SRC_TCM
  fill  SRC_SMEM
  fill  SRC_DRAM
  vnot.v v8, v8
  vnot.v v16, v16
  vnot.v v24, v24
  fill  DST_TCM
  fill  DST_SMEM
  fill  DST_DRAM
  vload_operands
  li    s2, SRC_TCM
  li    s3, SRC_SMEM
  li    s4, SRC_DRAM
  li    s5, DST_TCM
  li    s6, DST_SMEM
  li    s7, DST_DRAM

  each_cfg mask_cfg
  each_cfg mask_cfg

  # vl of zero moves nothing
  vsetivli t0, 0, e8, m1, tu, mu
  vlm.v v1, (s2)
  vsm.v v8, (s5)
  li    t0, 64
  vsetvli t1, t0, e8, m2, tu, mu
  vle8.v v24, (s5)

  csrwi vstart, 0
  li    a0, 0
  ret

  vec_data 0x5eed0208
