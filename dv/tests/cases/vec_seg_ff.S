# ============================================================================
# vec_seg_ff.S : Segment and fault-only-first accesses at every EEW
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define SRC_TCM    0x00012000
#define DST_TCM    0x00013000
#define SRC_SMEM   0x10001000
#define DST_SMEM   0x10002000
#define TCM_END    0x00020000

# ============================================================================
# Helpers
# ============================================================================
.macro readback base, bytes
  li    a5, \base
  li    a6, (\bytes) / 8
1:
  ld    t3, 0(a5)
  addi  a5, a5, 8
  addi  a6, a6, -1
  bnez  a6, 1b
.endm

.macro clear base, bytes
  li    a5, \base
  li    a6, (\bytes) / 8
1:
  sd    zero, 0(a5)
  addi  a5, a5, 8
  addi  a6, a6, -1
  bnez  a6, 1b
.endm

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

# Offsets (i mod 4) * \step at index width \eew and EMUL \emul into v16
.macro offsets eew, emul, step
  vsetvli t0, zero, e\eew, \emul, tu, mu
  vid.v v16
  vand.vi v16, v16, 3
  li    t3, \step
  vmul.vx v16, v16, t3
.endm

# ============================================================================
# One configuration
# ============================================================================
# SEW \sew and LMUL \lmul, accesses at EEW \eew with EMUL \emul. Unit-stride
# and strided segments have \nf fields of EMUL, indexed segments \nfx fields
# of LMUL. Every access is masked and starts at \start. Results land in
# v8 to v15, which hold SEW 8 data before each access.
.macro seg_case sew, lmul, eew, emul, nf, nfx, start
  .set seg_, \nf * \eew / 8
  .set segx_, \nfx * \sew / 8

  # Unit-stride and strided segment loads
  vcfg  \sew, \lmul, 1
  csrwi vstart, \start
  vlseg\nf\()e\eew\().v v8, (s2), v0.t
  vdump v8, 8
  li    t2, seg_ + \eew / 8
  csrwi vstart, \start
  vlsseg\nf\()e\eew\().v v8, (s3), t2, v0.t
  vdump v8, 8

  # Indexed segment loads, offsets at EEW and data at SEW
  offsets \eew, \emul, segx_
  vcfg  \sew, \lmul, 1
  csrwi vstart, \start
  vluxseg\nfx\()ei\eew\().v v8, (s2), v16, v0.t
  vdump v8, 8
  csrwi vstart, \start
  vloxseg\nfx\()ei\eew\().v v8, (s3), v16, v0.t
  vdump v8, 8

  # Segment stores from the loaded fields
  csrwi vstart, \start
  vsoxseg\nfx\()ei\eew\().v v8, (s4), v16, v0.t
  readback DST_TCM, 1024
  csrwi vstart, \start
  vsseg\nf\()e\eew\().v v8, (s4), v0.t
  readback DST_TCM, 1024
  li    t2, seg_ + \eew / 8
  csrwi vstart, \start
  vssseg\nf\()e\eew\().v v8, (s5), t2, v0.t
  readback DST_SMEM, 1024

  # Fault-only-first: element \start + 1 is the first past the TCM
  li    t1, TCM_END - (\start + 1) * \eew / 8
  csrwi vstart, \start
  vle\eew\()ff.v v8, (t1), v0.t
  csrr  t5, vl
  vdump v8, 8
  vcfg  \sew, \lmul, 1
  li    t1, TCM_END - (\start + 1) * seg_
  csrwi vstart, \start
  vlseg\nf\()e\eew\()ff.v v8, (t1), v0.t
  csrr  t5, vl
  vdump v8, 8

  # No fault at all, so vl stays
  vcfg  \sew, \lmul, 1
  csrwi vstart, \start
  vlseg\nf\()e\eew\()ff.v v8, (s2), v0.t
  csrr  t5, vl
  vdump v8, 8
  vload_operands
.endm

# ============================================================================
# Program
# ============================================================================
  .text
  .globl main
main:
  vload_operands
  li    s2, SRC_TCM
  li    s3, SRC_SMEM
  li    s4, DST_TCM
  li    s5, DST_SMEM

  # Sources from the operand table, destinations cleared
  fill  SRC_TCM
  fill  SRC_SMEM
  fill  TCM_END - 2048
  clear DST_TCM, 2048
  clear DST_SMEM, 2048
  vload_operands

  #        sew lmul eew emul nf nfx start
  seg_case 8,  mf8, 8,  mf8, 8, 8, 1
  seg_case 32, m1,  8,  mf4, 7, 8, 2
  seg_case 8,  m2,  8,  m2,  4, 4, 1
  seg_case 16, m4,  8,  m2,  3, 2, 3
  seg_case 8,  mf4, 16, mf2, 6, 5, 1
  seg_case 16, m1,  16, m1,  5, 3, 2
  seg_case 64, m2,  16, mf2, 8, 4, 1
  seg_case 32, m4,  16, m2,  4, 2, 2
  seg_case 8,  mf8, 32, mf2, 3, 7, 1
  seg_case 16, m2,  32, m4,  2, 4, 3
  seg_case 32, mf2, 32, mf2, 4, 6, 1
  seg_case 64, m1,  32, mf2, 7, 2, 2
  seg_case 8,  mf8, 64, m1,  8, 8, 1
  seg_case 16, mf2, 64, m2,  4, 3, 2
  seg_case 32, m2,  64, m4,  2, 4, 1
  seg_case 64, m1,  64, m1,  5, 5, 2

  csrwi vstart, 0
  li    a0, 0
  ret

  vec_data 0x5eed0178
