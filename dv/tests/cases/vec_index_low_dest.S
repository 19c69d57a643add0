# ============================================================================
# vec_index_low_dest.S : Indexed load over the low part of its index
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# Data block in the TCM and in the shared window, and the offset of the
# loaded elements inside it. The offset gives every index element two nonzero
# low bytes, and those bytes are what a tail or masked-off element keeps.
#define TCM_DATA   0x00016000
#define SMEM_DATA  0x10008000
#define INDEX_BASE 0x0a48

# Fills 4 KiB at \base with the operand table registers v8, v16 and v24
.macro fill_block base
  li    t1, \base
  li    t0, 256
  vsetvli t2, t0, e8, m8, tu, mu
  .rept 5
  vse8.v v8, (t1)
  addi  t1, t1, 256
  vse8.v v16, (t1)
  addi  t1, t1, 256
  vse8.v v24, (t1)
  addi  t1, t1, 256
  .endr
  vse8.v v8, (t1)
.endm

# Index group \vreg of \iregs registers at EEW \ieew, EMUL \iemul: byte
# offsets of SEW \sew elements in reverse order, INDEX_BASE added. Then the
# load \op at SEW \sew, LMUL \lmul writes its destination over the lowest
# register of the group, with vl = VLMAX - \trim, tail and mask undisturbed.
# The whole index group is dumped, so the kept bytes of the destination and
# the untouched index registers above it reach the trace.
.macro xload op, sew, lmul, ieew, iemul, vreg, iregs, base, mask, trim=3
  vsetvli t0, zero, e\ieew, \iemul, tu, mu
  vid.v \vreg
  addi  t2, t0, -1
  vrsub.vx \vreg, \vreg, t2
  .if \sew == 16
    vsll.vi \vreg, \vreg, 1
  .elseif \sew == 32
    vsll.vi \vreg, \vreg, 2
  .elseif \sew == 64
    vsll.vi \vreg, \vreg, 3
  .endif
  li    t2, INDEX_BASE
  vadd.vx \vreg, \vreg, t2
  li    a1, \base
  vcfg  \sew, \lmul, \trim
  .ifb \mask
    \op \vreg, (a1), \vreg
  .else
    \op \vreg, (a1), \vreg, \mask
  .endif
  vdump \vreg, \iregs
.endm

# Both orders, unmasked and masked
.macro xload4 sew, lmul, ieew, iemul, vreg, iregs, base=TCM_DATA, trim=3
  xload vluxei\ieew\().v, \sew, \lmul, \ieew, \iemul, \vreg, \iregs, \base, , \trim
  xload vluxei\ieew\().v, \sew, \lmul, \ieew, \iemul, \vreg, \iregs, \base, v0.t, \trim
  xload vloxei\ieew\().v, \sew, \lmul, \ieew, \iemul, \vreg, \iregs, \base, , \trim
  xload vloxei\ieew\().v, \sew, \lmul, \ieew, \iemul, \vreg, \iregs, \base, v0.t, \trim
.endm

  .text
  .globl main
main:
  vload_operands
  fill_block TCM_DATA
  fill_block SMEM_DATA
  vload_operands

  # 32-bit index under SEW 16 and SEW 8
  xload4 16, m1, 32, m2, v4, 2
  xload4 16, mf2, 32, m1, v5, 1
  xload4 16, m4, 32, m8, v8, 8
  xload4 8, m2, 32, m8, v16, 8
  xload4 8, mf2, 32, m2, v6, 2
  xload4 8, mf4, 32, m1, v3, 1

  # 64-bit index under SEW 8, 16 and 32
  xload4 8, m1, 64, m8, v8, 8
  xload4 8, mf2, 64, m4, v4, 4
  xload4 8, mf4, 64, m2, v2, 2
  xload4 8, mf8, 64, m1, v1, 1
  xload4 16, m1, 64, m4, v4, 4
  xload4 16, m2, 64, m8, v24, 8
  xload4 16, mf2, 64, m2, v6, 2
  xload4 16, mf4, 64, m1, v7, 1
  xload4 32, m1, 64, m2, v2, 2
  xload4 32, m2, 64, m4, v4, 4
  xload4 32, m4, 64, m8, v16, 8
  xload4 32, mf2, 64, m1, v5, 1

  # 16-bit index under SEW 8
  xload4 8, m1, 16, m2, v2, 2
  xload4 8, m4, 16, m8, v24, 8
  xload4 8, mf2, 16, m1, v7, 1

  # Shared window, full vl and a one-element vl
  xload4 16, m1, 32, m2, v4, 2, SMEM_DATA
  xload4 8, m1, 64, m8, v8, 8, SMEM_DATA
  xload4 32, m2, 64, m4, v4, 4, TCM_DATA, 0
  vload_operands
  xload4 8, m1, 64, m8, v16, 8, TCM_DATA, 31

  li    a0, 0
  ret

  vec_data 0x1dc0ffee
