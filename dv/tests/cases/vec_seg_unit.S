# ============================================================================
# vec_seg_unit.S : Unit-stride segment loads and stores at every nf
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

# ============================================================================
# Helpers
# ============================================================================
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

# Address \offset bytes into the TCM, shared or DRAM block held in \tcm,
# \smem or \dram
.macro pick reg, where, tcm, smem, dram, offset
  .if \where == 0
    addi  \reg, \tcm, \offset
  .elseif \where == 1
    addi  \reg, \smem, \offset
  .else
    addi  \reg, \dram, \offset
  .endif
.endm

.macro regs_of lmul
  .set regs_, 1
  .ifc \lmul, m2
    .set regs_, 2
  .endif
  .ifc \lmul, m4
    .set regs_, 4
  .endif
  .ifc \lmul, m8
    .set regs_, 8
  .endif
.endm

# \op \vd, <last field>, \vs1 on the field group of the load into v8
.macro last_field op, vd, vs1
  .set field_reg_, 8 + (nf_ - 1) * regs_
  .irp reg, 8, 9, 10, 11, 12, 13, 14, 15
    .if \reg == field_reg_
      \op \vd, v\reg, \vs1
    .endif
  .endr
.endm

# ============================================================================
# One configuration
# ============================================================================
# Each case takes the next of a few rotations: the memory of the masked
# access (TCM, shared, DRAM), vstart 0 to 3, tail policy and a start offset
# that is element-aligned but rarely group-aligned. Every fifth case runs at
# vl = VLMAX. Loads land in v8 upward, stores take v16 upward and every
# stored block is read back into v24. An arithmetic reader of the last field
# follows a load at once, and a write of the store data follows a store.
.set case_, 0

.macro unit_case eew, lmul, nf
  .set case_, case_ + 1
  .set nf_, \nf
  .set start_, case_ % 4
  .set near_, case_ % 3
  .set far_, (case_ + 1) % 3
  .set offset_, (case_ * 3 * \eew / 8) % 64
  .set trim_, 3
  .if case_ % 5 == 0
    .set trim_, 0
  .endif
  .if case_ % 2
    vcfg  \eew, \lmul, trim_, ta
  .else
    vcfg  \eew, \lmul, trim_
  .endif

  # Loads, each followed at once by a reader of its last field
  pick  a1, near_, s2, s3, s4, offset_
  csrwi vstart, start_
  vlseg\nf\()e\eew\().v v8, (a1), v0.t
  last_field vadd.vv, v24, v16
  pick  a1, far_, s2, s3, s4, 64 - offset_
  vlseg\nf\()e\eew\().v v8, (a1)
  last_field vxor.vv, v24, v8

  # Stores, the first followed at once by a write of its data
  pick  a2, near_, s5, s6, s7, offset_
  csrwi vstart, start_
  vsseg\nf\()e\eew\().v v16, (a2), v0.t
  vadd.vi v16, v16, 1
  pick  a3, far_, s5, s6, s7, 64 - offset_
  vsseg\nf\()e\eew\().v v8, (a3)

  # Read back
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  vle8.v v24, (a2)
  vle8.v v24, (a3)
.endm

.macro unit_cfg sew, lmul
  regs_of \lmul
  .irp nf, 2, 3, 4, 5, 6, 7, 8
    .if \nf * regs_ <= 8
      unit_case \sew, \lmul, \nf
    .endif
  .endr
.endm

# Eight accesses without a pause, loads into v8 and v16 and stores from
# them, each register group read by a store right after its load
.macro burst eew, lmul, nf
  vsetvli t0, zero, e\eew, \lmul, tu, mu
  addi  a1, s2, 8
  vlseg\nf\()e\eew\().v v8, (a1)
  addi  a1, s3, 16
  vlseg\nf\()e\eew\().v v16, (a1), v0.t
  addi  a2, s5, 24
  vsseg\nf\()e\eew\().v v8, (a2)
  addi  a1, s4, 32
  vlseg\nf\()e\eew\().v v8, (a1)
  addi  a3, s6, 40
  vsseg\nf\()e\eew\().v v16, (a3)
  vlseg\nf\()e\eew\().v v16, (a2)
  addi  a4, s7, 48
  vsseg\nf\()e\eew\().v v8, (a4), v0.t
  vsseg\nf\()e\eew\().v v16, (a3)
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  vle8.v v24, (a2)
  vle8.v v24, (a3)
  vle8.v v24, (a4)
.endm

# Segments at an EEW other than SEW, so EMUL is EEW / SEW * LMUL
.macro mixed sew, lmul, eew, nf
  .set case_, case_ + 1
  vcfg  \sew, \lmul, case_ % 4
  addi  a1, s3, (case_ * \eew / 8) % 64
  csrwi vstart, case_ % 3
  vlseg\nf\()e\eew\().v v8, (a1), v0.t
  addi  a1, s2, 64 - (case_ * \eew / 8) % 64
  vlseg\nf\()e\eew\().v v16, (a1)
  addi  a2, s5, (case_ * \eew / 8) % 64
  csrwi vstart, case_ % 3
  vsseg\nf\()e\eew\().v v16, (a2), v0.t
  addi  a3, s7, 8
  vsseg\nf\()e\eew\().v v8, (a3)
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  vle8.v v24, (a2)
  vle8.v v24, (a3)
.endm

.macro scalar_behind source, destination
  li    t0, 32
  vsetvli t1, t0, e8, m1, tu, mu
  li    t1, 0x0123456789abcdef
  vlseg8e8.v v8, (\source)
  sd    t1, 0(\source)
  sd    t1, 72(\source)
  sd    t1, 248(\source)
  vsseg8e8.v v8, (\destination)
  sd    t1, 8(\destination)
  sd    t1, 136(\destination)
  ld    t2, 136(\destination)
  vlseg8e8.v v16, (\source)
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  vle8.v v24, (\destination)
.endm

# ============================================================================
# Program
# ============================================================================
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

  each_cfg unit_cfg, m4

  #     sew lmul eew nf
  mixed 8,  m1,  16, 4
  mixed 8,  mf2, 32, 3
  mixed 8,  mf8, 64, 8
  mixed 16, mf2, 8,  7
  mixed 16, m1,  64, 2
  mixed 16, mf4, 32, 6
  mixed 32, m2,  8,  8
  mixed 32, m1,  16, 5
  mixed 32, m4,  16, 4
  mixed 64, m4,  8,  6
  mixed 64, m2,  32, 4
  mixed 64, m8,  16, 4
  vload_operands

  # Segment loads and stores back to back on all three memories
  burst 8, m1, 8
  burst 16, m2, 3
  burst 32, mf2, 5
  burst 64, m4, 2
  vload_operands

  # Scalar stores read by a segment load, segment stores read by scalar loads
  .irp base, s2, s3
    vsetivli t0, 8, e32, m1, tu, mu
    li    t1, 0x13572468
    sw    t1, 12(\base)
    sw    t1, 104(\base)
    vlseg4e32.v v8, (\base)
    vsseg4e32.v v16, (\base)
    lw    t2, 20(\base)
    lw    t2, 124(\base)
    vlseg4e32.v v8, (\base)
  .endr

  # Scalar stores right behind a segment load and a segment store of the
  # same words, which the load must not see and the store must not undo
  .irp pair, "s2, s5", "s3, s6"
    scalar_behind \pair
  .endr

  # vl of zero and a mask of zeros move nothing
  vsetivli t0, 0, e16, m2, tu, mu
  vlseg3e16.v v8, (s3)
  vsseg3e16.v v16, (s6)
  vsetivli t0, 4, e64, m1, tu, mu
  vmv.v.i v0, 0
  vsetivli t0, 12, e16, m1, tu, mu
  vlseg5e16.v v8, (s2), v0.t
  vsseg5e16.v v16, (s5), v0.t
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  vle8.v v24, (s5)
  vle8.v v24, (s6)
  vload_operands

  # Unmasked segment loads into v0, then a load masked by the result
  li    a1, SRC_TCM + 6
  vsetivli t0, 30, e8, m1, tu, mu
  vlseg3e8.v v0, (a1)
  vle8.v v24, (s2), v0.t
  li    a1, SRC_SMEM + 40
  vsetivli t0, 14, e16, m2, ta, mu
  vlseg4e16.v v0, (a1)
  vle16.v v24, (s3), v0.t

  csrwi vstart, 0
  li    a0, 0
  ret

  vec_data 0x5eed0201
