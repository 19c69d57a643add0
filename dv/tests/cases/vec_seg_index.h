/* ============================================================================
 * vec_seg_index.h : Indexed segment program against a scalar reference
 * ============================================================================ */

#ifndef VEC_SEG_INDEX_H
#define VEC_SEG_INDEX_H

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

# Offsets ((i >> \shift) * \mul + \add) % \mod * \pitch, or with
# \reverse (vl_ - 1 - i) * \pitch, for vl_ segments in v24 at EEW index_
# and EMUL 2 to the power emul_log_, computed at the index width and stored
# to INDEX_WORDS for the reference
.macro offsets shift, mul, add, mod, pitch, reverse=0
  .if index_ == 8
    index_vset 8, emul_log_, vl_
  .elseif index_ == 16
    index_vset 16, emul_log_, vl_
  .elseif index_ == 32
    index_vset 32, emul_log_, vl_
  .else
    index_vset 64, emul_log_, vl_
  .endif
  vid.v v24
  .if \reverse
    li    t1, vl_ - 1
    vrsub.vx v24, v24, t1
  .else
    vsrl.vi v24, v24, \shift
    li    t1, \mul
    vmul.vx v24, v24, t1
    li    t1, \add
    vadd.vx v24, v24, t1
    li    t1, \mod
    vremu.vx v24, v24, t1
  .endif
  li    t1, \pitch
  vmul.vx v24, v24, t1
  li    a5, INDEX_WORDS
  .if index_ == 8
    vse8.v v24, (a5)
  .elseif index_ == 16
    vse16.v v24, (a5)
  .elseif index_ == 32
    vse32.v v24, (a5)
  .else
    vse64.v v24, (a5)
  .endif
.endm

# ============================================================================
# One configuration
# ============================================================================
# Every case loads into v8 upward and stores v16 upward, once each, with
# the first legal index EEW from a rotating start. Load offsets visit the
# segments in reverse, in pairs that repeat, or scattered (i * 5 + 1 modulo
# vl), with a gap of one element after each segment, and odd cases take the
# ordered form. Even cases store unordered with the segments in reverse, and
# odd ones ordered with every offset twice, so the later active segment of
# a pair must win. Cases 2 and 3 modulo 4 mask the load, every third case
# the store. Every fourth load reads shared memory or DRAM and every eighth
# store writes there, the rest use the TCM. The reference reads the TCM copy of the
# source, which holds the same bytes.
.set case_, 0

.macro index_case sew, lmul, nf
  .set case_, case_ + 1
  .set seg_, \nf * \sew / 8
  .set elem_, \sew / 8
  seg_sizes \nf, BUDGET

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
    index_pair \sew, \lmul, \nf, 8
  .elseif index_ == 16
    index_pair \sew, \lmul, \nf, 16
  .elseif index_ == 32
    index_pair \sew, \lmul, \nf, 32
  .else
    index_pair \sew, \lmul, \nf, 64
  .endif
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  vadd.vi v16, v16, 3
.endm

.macro index_pair sew, lmul, nf, eew
  # Load
  .set pitch_, seg_ + elem_
  .if case_ % 3 == 0
    offsets 0, 0, 0, 1, pitch_, 1
  .elseif case_ % 3 == 1
    offsets 1, 1, 0, vl_, pitch_
  .else
    offsets 0, 5, 1, vl_, pitch_
  .endif
  .set where_, 0
  .if case_ % 4 == 3
    .set where_, 1 + (case_ / 4) % 2
  .endif
  pick  a1, where_, s2, s3, s4
  .if case_ % 2
    .if case_ % 4 == 1
      load_check 4 * case_ + 1, \sew, \lmul, \nf, 0, 0, INDEX_WORDS, s2, \
                 "vloxseg\nf\()ei\eew\().v v8, (a1), v24"
    .else
      load_check 4 * case_ + 1, \sew, \lmul, \nf, 1, 0, INDEX_WORDS, s2, \
                 "vloxseg\nf\()ei\eew\().v v8, (a1), v24, v0.t"
    .endif
  .else
    .if case_ % 4 == 2
      load_check 4 * case_ + 1, \sew, \lmul, \nf, 1, 0, INDEX_WORDS, s2, \
                 "vluxseg\nf\()ei\eew\().v v8, (a1), v24, v0.t"
    .else
      load_check 4 * case_ + 1, \sew, \lmul, \nf, 0, 0, INDEX_WORDS, s2, \
                 "vluxseg\nf\()ei\eew\().v v8, (a1), v24"
    .endif
  .endif

  # Store
  .set first_, 0
  .if case_ % 2
    offsets 1, 1, 0, vl_, seg_
    .set last_, ((vl_ - 1) / 2) * seg_
  .else
    offsets 0, 0, 0, 1, seg_, 1
    .set last_, (vl_ - 1) * seg_
  .endif
  .if \eew == 8 && last_ > 255
    .set last_, 255
  .endif
  .set low_, (first_ - 8) & ~31
  .set high_, (last_ + seg_ + 8 + 31) & ~31
  .set where_, 0
  .if case_ % 8 == 1
    .set where_, 1 + (case_ / 8) % 2
  .endif
  pick  s1, where_, s5, s6, s7
  .if case_ % 2
    .if case_ % 3
      store_check 4 * case_ + 2, \sew, \lmul, \nf, 0, 0, INDEX_WORDS, s1, low_, high_, \
                  "vsoxseg\nf\()ei\eew\().v v16, (s1), v24"
    .else
      store_check 4 * case_ + 2, \sew, \lmul, \nf, 1, 0, INDEX_WORDS, s1, low_, high_, \
                  "vsoxseg\nf\()ei\eew\().v v16, (s1), v24, v0.t"
    .endif
  .else
    .if case_ % 3
      store_check 4 * case_ + 2, \sew, \lmul, \nf, 0, 0, INDEX_WORDS, s1, low_, high_, \
                  "vsuxseg\nf\()ei\eew\().v v16, (s1), v24"
    .else
      store_check 4 * case_ + 2, \sew, \lmul, \nf, 1, 0, INDEX_WORDS, s1, low_, high_, \
                  "vsuxseg\nf\()ei\eew\().v v16, (s1), v24, v0.t"
    .endif
  .endif
.endm

.macro index_cfg sew, lmul
  seg_logs \sew, \lmul
  .irp nf, 2, 3, 4, 5, 6, 7, 8
    .if \nf * regs_ <= 8
      index_case \sew, \lmul, \nf
    .endif
  .endr
.endm

# The configurations at SEG_SEW_LOW and SEG_SEW_HIGH only
.macro index_part sew, lmul
  .if \sew == SEG_SEW_LOW || \sew == SEG_SEW_HIGH
    index_cfg \sew, \lmul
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

  each_cfg index_part, m4

  csrwi vstart, 0
  li    a0, 0
fail:
  mv    ra, s11
  ret

  seg_routines

  vec_data SEG_SEED

#endif
#endif
