/* ============================================================================
 * vec_seg_stride.h : Strided segment program against a scalar reference
 * ============================================================================ */

#ifndef VEC_SEG_STRIDE_H
#define VEC_SEG_STRIDE_H

#include "vec_seg_check.h"

#ifdef __ASSEMBLER__

#define SRC_TCM    0x00012000
#define DST_TCM    0x00013000
#define SRC_SMEM   0x10001000
#define DST_SMEM   0x10002000
#define SRC_DRAM   0x80200000
#define DST_DRAM   0x80201000
#define BUDGET     32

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

# The middle of the TCM, shared or DRAM block held in \tcm, \smem or \dram
.macro pick reg, where, tcm, smem, dram
  .if \where == 0
    mv    \reg, \tcm
  .elseif \where == 1
    mv    \reg, \smem
  .else
    mv    \reg, \dram
  .endif
.endm

# ============================================================================
# One configuration
# ============================================================================
# Every case loads into v8 upward and stores v16 upward, once each. The
# load stride steps through a gap after the segment, the segment length
# backwards, zero and one element (overlapping segments). The store stride
# steps through a gap, backwards, zero (one active segment, from vstart) and
# backwards with a gap. Even cases mask the load, every third the store.
# Every fourth load reads shared memory or DRAM and every eighth store
# writes there, the rest use the TCM. The reference reads the TCM copy of
# the source, which holds the same bytes.
.set case_, 0

.macro stride_case sew, lmul, nf
  .set case_, case_ + 1
  .set seg_, \nf * \sew / 8
  .set elem_, \sew / 8
  seg_sizes \nf, BUDGET

  # Load
  .set kind_, case_ % 4
  .if kind_ == 0
    .set stride_, seg_ + elem_
  .elseif kind_ == 1
    .set stride_, -seg_
  .elseif kind_ == 2
    .set stride_, 0
  .else
    .set stride_, elem_
  .endif
  .set where_, 0
  .if kind_ == 3
    .set where_, 1 + (case_ / 4) % 2
  .endif
  pick  a1, where_, s2, s3, s4
  li    t2, stride_
  .if case_ % 2
    load_check 4 * case_ + 1, \sew, \lmul, \nf, 0, stride_, 0, s2, \
               "vlsseg\nf\()e\sew\().v v8, (a1), t2"
  .else
    load_check 4 * case_ + 1, \sew, \lmul, \nf, 1, stride_, 0, s2, \
               "vlsseg\nf\()e\sew\().v v8, (a1), t2, v0.t"
  .endif

  # Store
  .set kind_, (case_ + 1) % 4
  .if kind_ == 0
    .set stride_, seg_ + elem_
  .elseif kind_ == 1
    .set stride_, -seg_
  .elseif kind_ == 2
    .set stride_, 0
    .set start_, vl_ - 1
  .else
    .set stride_, -seg_ - 2 * elem_
  .endif
  .set where_, 0
  .if case_ % 8 == 1
    .set where_, 1 + (case_ / 8) % 2
  .endif
  .set first_, 0
  .set last_, (vl_ - 1) * stride_
  .if last_ < first_
    .set low_, (last_ - 8) & ~31
    .set high_, (first_ + seg_ + 8 + 31) & ~31
  .else
    .set low_, (first_ - 8) & ~31
    .set high_, (last_ + seg_ + 8 + 31) & ~31
  .endif
  pick  s1, where_, s5, s6, s7
  li    t2, stride_
  .if case_ % 3
    store_check 4 * case_ + 2, \sew, \lmul, \nf, 0, stride_, 0, s1, low_, high_, \
                "vssseg\nf\()e\sew\().v v16, (s1), t2"
  .else
    store_check 4 * case_ + 2, \sew, \lmul, \nf, 1, stride_, 0, s1, low_, high_, \
                "vssseg\nf\()e\sew\().v v16, (s1), t2, v0.t"
  .endif
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  vadd.vi v16, v16, 3
.endm

.macro stride_cfg sew, lmul
  seg_logs \sew, \lmul
  .irp nf, 2, 3, 4, 5, 6, 7, 8
    .if \nf * regs_ <= 8
      stride_case \sew, \lmul, \nf
    .endif
  .endr
.endm

# The configurations at SEG_SEW_LOW and SEG_SEW_HIGH only
.macro stride_part sew, lmul
  .if \sew == SEG_SEW_LOW || \sew == SEG_SEW_HIGH
    stride_cfg \sew, \lmul
  .endif
.endm

# ============================================================================
# Program
# ============================================================================
  .text
  .globl main
main:
  mv    s11, ra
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
  mask_copy
  li    s2, SRC_TCM + 1024
  li    s3, SRC_SMEM + 1024
  li    s4, SRC_DRAM + 1024
  li    s5, DST_TCM + 1024
  li    s6, DST_SMEM + 1024
  li    s7, DST_DRAM + 1024

  each_cfg stride_part, m4

  csrwi vstart, 0
  li    a0, 0
fail:
  mv    ra, s11
  ret

  seg_routines

  vec_data SEG_SEED

#endif
#endif
