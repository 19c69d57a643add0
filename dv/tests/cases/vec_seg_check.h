/* ============================================================================
 * vec_seg_check.h : Scalar reference checks of segment accesses
 * ============================================================================ */

#ifndef VEC_SEG_CHECK_H
#define VEC_SEG_CHECK_H

#include "vec_test.h"

/* TCM areas: register images, expected memory, index table, mask bytes */
#define IMAGE_OLD   0x00014000
#define IMAGE_NEW   0x00014100
#define IMAGE_DATA  0x00014200
#define MASK_BYTES  0x00014300
#define INDEX_WORDS 0x00014400
#define EXPECT_MEM  0x00015000

#ifdef __ASSEMBLER__

# ============================================================================
# Reference routines
# ============================================================================
# seg_patch walks the segments of one access from vstart to vl and copies
# the fields of every active segment between memory and a register image.
#   a0  memory address of segment 0
#   a1  stride in bytes, used when a2 is zero
#   a2  table of offsets, or zero
#   t5  log2 of the offset bytes
#   a3  vstart
#   a4  vl
#   a5  mask bytes, or zero when unmasked
#   a6  log2 of the element bytes
#   a7  nf
#   s8  bytes from one field's registers to the next
#   s9  register image
#   s10 zero to copy memory to the image (load), one for the reverse (store)
# It overwrites s10 and t0 to t6.
# same_dwords compares a2 dwords at a0 and a1 and returns a0 zero when equal.
# copy_dwords copies a2 dwords from a0 to a1 and leaves t2 alone. Both take
# four at a time, so a2 must be a multiple of four.
.macro seg_routines
  .balign 4
seg_patch:
  slli  t0, s10, 2
  add   t0, t0, a6
  slli  t0, t0, 5
  la    s10, 30f
  add   s10, s10, t0
  mul   t6, a3, a1
  add   t6, t6, a0
  mv    t4, a3
1:
  bgeu  t4, a4, 9f
  beqz  a5, 2f
  srli  t0, t4, 3
  add   t0, t0, a5
  lbu   t0, 0(t0)
  andi  t1, t4, 7
  srl   t0, t0, t1
  andi  t0, t0, 1
  beqz  t0, 8f
2:
  mv    t0, t6
  beqz  a2, 4f
  sll   t0, t4, t5
  add   t0, t0, a2
  li    t1, 2
  beq   t5, t1, 6f
  bltu  t5, t1, 7f
  ld    t0, 0(t0)
  j     3f
6:
  lwu   t0, 0(t0)
  j     3f
7:
  beqz  t5, 5f
  lhu   t0, 0(t0)
  j     3f
5:
  lbu   t0, 0(t0)
3:
  add   t0, t0, a0
4:
  sll   t1, t4, a6
  add   t1, t1, s9
  mv    t2, a7
  jr    s10
8:
  addi  t4, t4, 1
  add   t6, t6, a1
  j     1b
9:
  ret

  # Field copies, one slot of 32 bytes per element width, loads first
  .balign 32
30:
  lbu   t3, 0(t0)
  sb    t3, 0(t1)
  addi  t0, t0, 1
  add   t1, t1, s8
  addi  t2, t2, -1
  bnez  t2, 30b
  j     8b
  .balign 32
31:
  lhu   t3, 0(t0)
  sh    t3, 0(t1)
  addi  t0, t0, 2
  add   t1, t1, s8
  addi  t2, t2, -1
  bnez  t2, 31b
  j     8b
  .balign 32
32:
  lwu   t3, 0(t0)
  sw    t3, 0(t1)
  addi  t0, t0, 4
  add   t1, t1, s8
  addi  t2, t2, -1
  bnez  t2, 32b
  j     8b
  .balign 32
33:
  ld    t3, 0(t0)
  sd    t3, 0(t1)
  addi  t0, t0, 8
  add   t1, t1, s8
  addi  t2, t2, -1
  bnez  t2, 33b
  j     8b
  .balign 32
34:
  lbu   t3, 0(t1)
  sb    t3, 0(t0)
  addi  t0, t0, 1
  add   t1, t1, s8
  addi  t2, t2, -1
  bnez  t2, 34b
  j     8b
  .balign 32
35:
  lhu   t3, 0(t1)
  sh    t3, 0(t0)
  addi  t0, t0, 2
  add   t1, t1, s8
  addi  t2, t2, -1
  bnez  t2, 35b
  j     8b
  .balign 32
36:
  lwu   t3, 0(t1)
  sw    t3, 0(t0)
  addi  t0, t0, 4
  add   t1, t1, s8
  addi  t2, t2, -1
  bnez  t2, 36b
  j     8b
  .balign 32
37:
  ld    t3, 0(t1)
  sd    t3, 0(t0)
  addi  t0, t0, 8
  add   t1, t1, s8
  addi  t2, t2, -1
  bnez  t2, 37b
  j     8b

same_dwords:
  ld    t0, 0(a0)
  ld    t1, 0(a1)
  bne   t0, t1, 1f
  ld    t0, 8(a0)
  ld    t1, 8(a1)
  bne   t0, t1, 1f
  ld    t0, 16(a0)
  ld    t1, 16(a1)
  bne   t0, t1, 1f
  ld    t0, 24(a0)
  ld    t1, 24(a1)
  bne   t0, t1, 1f
  addi  a0, a0, 32
  addi  a1, a1, 32
  addi  a2, a2, -4
  bnez  a2, same_dwords
  li    a0, 0
  ret
1:
  li    a0, 1
  ret

copy_dwords:
  ld    t0, 0(a0)
  ld    t1, 8(a0)
  ld    t3, 16(a0)
  ld    t4, 24(a0)
  sd    t0, 0(a1)
  sd    t1, 8(a1)
  sd    t3, 16(a1)
  sd    t4, 24(a1)
  addi  a0, a0, 32
  addi  a1, a1, 32
  addi  a2, a2, -4
  bnez  a2, copy_dwords
  ret
.endm

# ============================================================================
# Set-up
# ============================================================================
# Mask bytes of v0 (the operand table's mask) for the reference
.macro mask_copy
  la    a5, vec_mask
  li    a6, MASK_BYTES
  .irp off, 0, 8, 16, 24
    ld    t0, \off(a5)
    sd    t0, \off(a6)
  .endr
.endm

# log2 of an LMUL and of a SEW, and the register count of one field
.macro seg_logs sew, lmul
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
  .set vlmax_, 256 >> sew_log_
  .if lmul_log_ >= 0
    .set vlmax_, vlmax_ << lmul_log_
  .else
    .set vlmax_, vlmax_ >> -lmul_log_
  .endif
.endm

# vl and vstart of a case. vl is VLMAX less a tail of three (none in every
# fifth case), and at most four elements past the first register of a field
# when a field takes several registers. vstart rotates from 0 to 3 and is
# raised so that at most BUDGET field elements are active, to keep the
# scalar reference short.
.macro seg_sizes nf, budget
  .set vl_, vlmax_
  .if case_ % 5
    .if vl_ > 3
      .set vl_, vl_ - 3
    .endif
  .endif
  .if regs_ > 1
    .if vl_ > (256 >> sew_log_) + 4
      .set vl_, (256 >> sew_log_) + 4
    .endif
  .endif
  .set start_, case_ % 4
  .if start_ >= vl_
    .set start_, 0
  .endif
  .if (vl_ - start_) * \nf > \budget
    .set start_, vl_ - \budget / \nf
  .endif
.endm

# vtype at SEW \sew and LMUL \lmul with vl \count, undisturbed
.macro seg_vset sew, lmul, count
  li    t0, \count
  vsetvli t0, t0, e\sew, \lmul, tu, mu
.endm

# vtype of an index group: EEW \eew, EMUL 2 to the power \emul_log
.macro index_vset eew, emul_log, count
  li    t0, \count
  .if \emul_log == -3
    vsetvli t0, t0, e\eew, mf8, tu, mu
  .elseif \emul_log == -2
    vsetvli t0, t0, e\eew, mf4, tu, mu
  .elseif \emul_log == -1
    vsetvli t0, t0, e\eew, mf2, tu, mu
  .elseif \emul_log == 0
    vsetvli t0, t0, e\eew, m1, tu, mu
  .elseif \emul_log == 1
    vsetvli t0, t0, e\eew, m2, tu, mu
  .elseif \emul_log == 2
    vsetvli t0, t0, e\eew, m4, tu, mu
  .else
    vsetvli t0, t0, e\eew, m8, tu, mu
  .endif
.endm

# ============================================================================
# Checks
# ============================================================================
# Runs load \op into v8 upward and checks the field registers and the one
# above them against their image before it, with the active fields of
# segments vstart to vl - 1 replaced from the TCM copy of the source at
# \mirror (a register). \table is INDEX_WORDS for an indexed load and zero
# for a strided one. Fails with \code.
.macro load_check code, sew, lmul, nf, masked, stride, table, mirror, op
  .set checked_, \nf * regs_ + 1
  .if checked_ > 8
    .set checked_, 8
  .endif
  li    a5, IMAGE_OLD
  vs8r.v v8, (a5)
  seg_vset \sew, \lmul, vl_
  li    t1, start_
  csrw  vstart, t1
  \op
  li    a5, IMAGE_NEW
  vs8r.v v8, (a5)
  mv    a0, \mirror
  li    a1, \stride
  li    a2, \table
  li    a3, start_
  li    a4, vl_
  .if \masked
    li    a5, MASK_BYTES
  .else
    li    a5, 0
  .endif
  li    a6, sew_log_ - 3
  li    a7, \nf
  li    s8, 32 * regs_
  li    s9, IMAGE_OLD
  .if \table
    li    t5, index_log_ - 3
  .endif
  li    s10, 0
  call  seg_patch
  li    a0, IMAGE_OLD
  li    a1, IMAGE_NEW
  li    a2, 4 * checked_
  call  same_dwords
  beqz  a0, 1f
  li    a0, \code
  j     fail
1:
.endm

# Runs store \op of v16 upward with its base in a register \base and checks
# the bytes from \low to \high around the base (relative, both multiples of
# 32) against their image before it, with the active fields of segments
# vstart to vl - 1 written from the register image. Fails with \code.
.macro store_check code, sew, lmul, nf, masked, stride, table, base, low, high, op
  addi  a0, \base, \low
  li    a1, EXPECT_MEM
  li    a2, ((\high) - (\low)) / 8
  call  copy_dwords
  li    a5, IMAGE_DATA
  vs8r.v v16, (a5)
  seg_vset \sew, \lmul, vl_
  li    t1, start_
  csrw  vstart, t1
  \op
  li    a0, EXPECT_MEM - (\low)
  li    a1, \stride
  li    a2, \table
  li    a3, start_
  li    a4, vl_
  .if \masked
    li    a5, MASK_BYTES
  .else
    li    a5, 0
  .endif
  li    a6, sew_log_ - 3
  li    a7, \nf
  li    s8, 32 * regs_
  li    s9, IMAGE_DATA
  .if \table
    li    t5, index_log_ - 3
  .endif
  li    s10, 1
  call  seg_patch
  addi  a0, \base, \low
  li    a1, EXPECT_MEM
  li    a2, ((\high) - (\low)) / 8
  call  same_dwords
  beqz  a0, 1f
  li    a0, \code
  j     fail
1:
.endm

#endif
#endif
