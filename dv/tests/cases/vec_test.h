/* ============================================================================
 * vec_test.h : Assembler macros for the vector test programs
 * ============================================================================ */

#ifndef VEC_TEST_H
#define VEC_TEST_H

#include "jv_test.h"

/* Operand table: v8 to v31 and the mask in v0 are loaded from it */
#define VEC_TABLE_BYTES   1024
#define VEC_DUMP_ADDR     0x00014000

#ifdef __ASSEMBLER__

# ============================================================================
# Configuration
# ============================================================================
# vcfg sets SEW and LMUL with vl = VLMAX - trim (at least 1), tail and mask
# undisturbed. vlmax_ and nregs_ hold the register count of the group for the
# macros below.
.macro vcfg sew, lmul, trim=3, pol=tu
  .set vlmax_, 256 / \sew
  .set nregs_, 1
  .ifc \lmul, m2
    .set vlmax_, vlmax_ * 2
    .set nregs_, 2
  .endif
  .ifc \lmul, m4
    .set vlmax_, vlmax_ * 4
    .set nregs_, 4
  .endif
  .ifc \lmul, m8
    .set vlmax_, vlmax_ * 8
    .set nregs_, 8
  .endif
  .ifc \lmul, mf2
    .set vlmax_, vlmax_ / 2
  .endif
  .ifc \lmul, mf4
    .set vlmax_, vlmax_ / 4
  .endif
  .ifc \lmul, mf8
    .set vlmax_, vlmax_ / 8
  .endif
  .if vlmax_ > \trim
    li    a0, vlmax_ - \trim
  .else
    li    a0, vlmax_
  .endif
  .ifc \pol, tu
    vsetvli t0, a0, e\sew, \lmul, tu, mu
  .else
    vsetvli t0, a0, e\sew, \lmul, ta, ma
  .endif
.endm

# Calls \body sew, lmul for every legal pair at ELEN 64, up to LMUL \top
.macro each_cfg body, top=m8
  \body 8, mf8
  \body 8, mf4
  \body 16, mf4
  \body 8, mf2
  \body 16, mf2
  \body 32, mf2
  .irp sew, 8, 16, 32, 64
    \body \sew, m1
    .ifnc \top, m1
      \body \sew, m2
      .ifnc \top, m2
        \body \sew, m4
        .ifnc \top, m4
          \body \sew, m8
        .endif
      .endif
    .endif
  .endr
.endm

# ============================================================================
# Operands and results
# ============================================================================
# Loads v8 to v31 from the operand table and v0 from the mask pattern
.macro vload_operands
  la    a4, vec_table
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  vle8.v v8, (a4)
  addi  a4, a4, 256
  vle8.v v16, (a4)
  addi  a4, a4, 256
  vle8.v v24, (a4)
  la    a4, vec_mask
  vsetivli t1, 4, e64, m1, tu, mu
  vle64.v v0, (a4)
.endm

# Stores register group \vreg of n registers to the dump area in the TCM and
# reads it back into t3 word by word, so every result also reaches the scalar
# trace
.macro vdump vreg, n=nregs_
  li    a5, VEC_DUMP_ADDR
  .if (\n) == 8
    vs8r.v \vreg, (a5)
  .elseif (\n) == 4
    vs4r.v \vreg, (a5)
  .elseif (\n) == 2
    vs2r.v \vreg, (a5)
  .else
    vs1r.v \vreg, (a5)
  .endif
  li    a6, 4 * (\n)
  .ifgt (\n) - 8
    .error "vdump: group larger than eight registers"
  .endif
1:
  ld    t3, 0(a5)
  addi  a5, a5, 8
  addi  a6, a6, -1
  bnez  a6, 1b
.endm

# One instruction \op.\form with an optional mask operand, and the same
# followed by a dump of its destination
.macro vop op, form, vd, vs2, src, mask
  .ifb \mask
    \op\().\form \vd, \vs2, \src
  .else
    \op\().\form \vd, \vs2, \src, \mask
  .endif
.endm

.macro vopd op, form, vd, vs2, src, mask
  vop   \op, \form, \vd, \vs2, \src, \mask
  vdump \vd
.endm

# The same for a mask result, one register
.macro vopm op, form, vd, vs2, src, mask
  vop   \op, \form, \vd, \vs2, \src, \mask
  vdump \vd, 1
.endm

# Reads vxsat into t4 and clears it
.macro vsat_read
  csrr  t4, vxsat
  csrwi vxsat, 0
.endm

# ============================================================================
# Data
# ============================================================================
# Operand table from a linear congruential generator. Fixed dwords hold the
# divide and saturation corners at every SEW: v8 dwords 1 and 2 and v16 dword
# 34 are the most negative value, v16 dword 32 is zero and 33 is minus one,
# v8 dword 3 and v16 dword 35 are the most positive value.
.macro vec_data seed
  .data
  .balign 64
  .globl vec_table
vec_table:
  .set lcg_, \seed
  .set index_, 0
  .rept VEC_TABLE_BYTES / 8
    .set lcg_, (lcg_ * 6364136223846793005 + 1442695040888963407) & 0xffffffffffffffff
    .if index_ == 1 || index_ == 2 || index_ == 34
      .dword 0x8000000000000000
    .elseif index_ == 3 || index_ == 35
      .dword 0x7fffffffffffffff
    .elseif index_ == 32
      .dword 0
    .elseif index_ == 33
      .dword 0xffffffffffffffff
    .else
      .dword lcg_
    .endif
    .set index_, index_ + 1
  .endr
  .balign 64
  .globl vec_mask
vec_mask:
  .dword 0x5a3cf00f96c3a55a, 0x0123456789abcdef, 0xfedcba9876543210, 0xdeadbeef0ff1ce55
  .text
.endm

#endif
#endif
