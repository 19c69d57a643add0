# ============================================================================
# vec_seg_stride_index.S : Strided and indexed segments at every nf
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

# Address \offset bytes from the middle of the TCM, shared or DRAM block
# held in \tcm, \smem or \dram
.macro pick reg, where, tcm, smem, dram, offset=0
  .if \where == 0
    addi  \reg, \tcm, \offset
  .elseif \where == 1
    addi  \reg, \smem, \offset
  .else
    addi  \reg, \dram, \offset
  .endif
.endm

# Strided stores reach from 256 bytes below their base to 384 above it
.macro readback base
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  addi  a5, \base, -256
  vle8.v v24, (a5)
  vle8.v v24, (\base)
  li    t0, 128
  vsetvli t1, t0, e8, m4, tu, mu
  addi  a5, \base, 256
  vle8.v v24, (a5)
.endm

# log2 of an LMUL and of a SEW
.macro logs sew, lmul
  .set lmul_log_, 0
  .ifc \lmul, mf8
    .set lmul_log_, -3
  .endif
  .ifc \lmul, mf4
    .set lmul_log_, -2
  .endif
  .ifc \lmul, mf2
    .set lmul_log_, -1
  .endif
  .ifc \lmul, m2
    .set lmul_log_, 1
  .endif
  .ifc \lmul, m4
    .set lmul_log_, 2
  .endif
  .ifc \lmul, m8
    .set lmul_log_, 3
  .endif
  .set regs_, 1
  .if lmul_log_ > 0
    .set regs_, 1 << lmul_log_
  .endif
  .set sew_log_, 3
  .if \sew == 16
    .set sew_log_, 4
  .elseif \sew == 32
    .set sew_log_, 5
  .elseif \sew == 64
    .set sew_log_, 6
  .endif
.endm

# vtype of the index group: EEW \eew, EMUL 2 to the power \emul_log, vl in s8
.macro vset_index eew, emul_log
  .if \emul_log == -3
    vsetvli t1, s8, e\eew, mf8, tu, mu
  .elseif \emul_log == -2
    vsetvli t1, s8, e\eew, mf4, tu, mu
  .elseif \emul_log == -1
    vsetvli t1, s8, e\eew, mf2, tu, mu
  .elseif \emul_log == 0
    vsetvli t1, s8, e\eew, m1, tu, mu
  .elseif \emul_log == 1
    vsetvli t1, s8, e\eew, m2, tu, mu
  .elseif \emul_log == 2
    vsetvli t1, s8, e\eew, m4, tu, mu
  .else
    vsetvli t1, s8, e\eew, m8, tu, mu
  .endif
.endm

.macro config sew, lmul
  .if case_ % 2
    vcfg  \sew, \lmul, trim_, ta
  .else
    vcfg  \sew, \lmul, trim_
  .endif
  mv    s8, t0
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
# As in vec_seg_unit, each case takes the next memory (TCM, shared, DRAM),
# vstart, tail policy and, every fifth case, vl = VLMAX. Loads land in v8
# upward, stores take v16 upward, indices sit in v24 and every stored block
# is read back into v24. An arithmetic reader of the last field follows a
# load at once, and a write of the store data follows a store.
.set case_, 0

.macro stride_case sew, lmul, nf
  .set case_, case_ + 1
  .set nf_, \nf
  .set start_, case_ % 4
  .set near_, case_ % 3
  .set far_, (case_ + 1) % 3
  .set seg_, \nf * \sew / 8
  .set trim_, 3
  .if case_ % 5 == 0
    .set trim_, 0
  .endif
  .if case_ % 3 == 0
    .set stride_, seg_ + \sew / 8
  .elseif case_ % 3 == 1
    .set stride_, -seg_
  .else
    .set stride_, 0
  .endif
  config \sew, \lmul

  # Strided loads, the second with the plain segment stride or a negative gap
  pick  a1, near_, s2, s3, s4
  li    t2, stride_
  csrwi vstart, start_
  vlsseg\nf\()e\sew\().v v8, (a1), t2, v0.t
  last_field vadd.vv, v24, v16
  pick  a1, far_, s2, s3, s4
  .if case_ % 2
    li    t2, seg_
  .else
    li    t2, -seg_ - 2 * \sew / 8
  .endif
  vlsseg\nf\()e\sew\().v v8, (a1), t2

  # Strided stores, with a gap up and packed down
  pick  a2, near_, s5, s6, s7
  li    t2, seg_ + \sew / 8
  csrwi vstart, start_
  vssseg\nf\()e\sew\().v v16, (a2), t2, v0.t
  vadd.vi v16, v16, 1
  pick  a3, far_, s5, s6, s7
  li    t2, -seg_
  vssseg\nf\()e\sew\().v v8, (a3), t2
  readback a2
  readback a3

  # Indexed accesses with the first legal index EEW from a rotating start
  logs  \sew, \lmul
  .set index_, 0
  .irp k, 0, 1, 2, 3
    .if index_ == 0
      .set index_log_, 3 + (case_ + \k) % 4
      .set emul_log_, lmul_log_ + index_log_ - sew_log_
      .if emul_log_ >= -3 && emul_log_ <= 3
        .set index_, 1 << index_log_
      .endif
    .endif
  .endr
  .if index_ == 8
    index_case \sew, \lmul, \nf, 8
  .elseif index_ == 16
    index_case \sew, \lmul, \nf, 16
  .elseif index_ == 32
    index_case \sew, \lmul, \nf, 32
  .else
    index_case \sew, \lmul, \nf, 64
  .endif
.endm

# Offsets visit the segments in reverse, and the ordered store gets each
# offset twice so the later segment must win
.macro index_case sew, lmul, nf, eew
  vset_index \eew, emul_log_
  vid.v v24
  addi  t2, s8, -1
  vrsub.vx v24, v24, t2
  li    t3, seg_
  vmul.vx v24, v24, t3
  config \sew, \lmul

  pick  a1, near_, s2, s3, s4
  csrwi vstart, start_
  vluxseg\nf\()ei\eew\().v v8, (a1), v24, v0.t
  last_field vsub.vv, v16, v8
  pick  a1, far_, s2, s3, s4
  vloxseg\nf\()ei\eew\().v v8, (a1), v24
  pick  a2, near_, s5, s6, s7
  csrwi vstart, start_
  vsuxseg\nf\()ei\eew\().v v16, (a2), v24, v0.t

  vset_index \eew, emul_log_
  vid.v v24
  vsrl.vi v24, v24, 1
  li    t3, seg_
  vmul.vx v24, v24, t3
  config \sew, \lmul
  pick  a3, far_, s5, s6, s7
  csrwi vstart, start_
  vsoxseg\nf\()ei\eew\().v v8, (a3), v24
  readback a2
  readback a3
.endm

.macro stride_cfg sew, lmul
  logs  \sew, \lmul
  .irp nf, 2, 3, 4, 5, 6, 7, 8
    .if \nf * regs_ <= 8
      stride_case \sew, \lmul, \nf
    .endif
  .endr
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
  li    s2, SRC_TCM + 1024
  li    s3, SRC_SMEM + 1024
  li    s4, SRC_DRAM + 1024
  li    s5, DST_TCM + 1024
  li    s6, DST_SMEM + 1024
  li    s7, DST_DRAM + 1024

  each_cfg stride_cfg, m4

  csrwi vstart, 0
  li    a0, 0
  ret

  vec_data 0x5eed0202
