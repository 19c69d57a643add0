# ============================================================================
# vec_loadstore.S : Vector loads and stores in every addressing mode
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define SRC_TCM    0x00012000
#define DST_TCM    0x00013000
#define SRC_SMEM   0x10001000
#define DST_SMEM   0x10002000
#define TCM_END    0x00020000

# Reads \bytes of memory at \base back into t3
.macro readback base, bytes
  li    a5, \base
  li    a6, ((\bytes) + 7) / 8
1:
  ld    t3, 0(a5)
  addi  a5, a5, 8
  addi  a6, a6, -1
  bnez  a6, 1b
.endm

# Clears \bytes of memory at \base with scalar stores
.macro clear base, bytes
  li    a5, \base
  li    a6, (\bytes) / 8
1:
  sd    zero, 0(a5)
  addi  a5, a5, 8
  addi  a6, a6, -1
  bnez  a6, 1b
.endm

# Smallest whole-register count holding n registers
.macro wholeregs n
  .if (\n) > 4
    .set whole_, 8
  .elseif (\n) > 2
    .set whole_, 4
  .else
    .set whole_, (\n)
  .endif
.endm

# One segment load and store of \nf fields into v16
.macro segment sew, nf
  vlseg\nf\()e\sew\().v v16, (s2)
  wholeregs nregs_ * \nf
  vdump v16, whole_
  vlseg\nf\()e\sew\().v v16, (s3), v0.t
  vdump v16, whole_
  vsseg\nf\()e\sew\().v v16, (s4), v0.t
  readback DST_TCM, 256
.endm

.macro ls_cfg sew, lmul
  vcfg  \sew, \lmul
  .set ebytes_, \sew / 8
  .set span_, vlmax_ * ebytes_

  # Unit stride, TCM and shared memory
  vle\sew\().v v24, (s2)
  vdump v24
  vle\sew\().v v24, (s3), v0.t
  vdump v24
  vse\sew\().v v8, (s4)
  readback DST_TCM, span_
  vse\sew\().v v16, (s5), v0.t
  readback DST_SMEM, span_

  # Strided, positive, negative and zero stride
  li    t2, 3 * ebytes_
  vlse\sew\().v v24, (s2), t2
  vdump v24
  li    t2, -2 * ebytes_
  addi  t1, s3, 1024
  vlse\sew\().v v24, (t1), t2, v0.t
  vdump v24
  vlse\sew\().v v24, (s2), zero
  vdump v24
  li    t2, 2 * ebytes_
  vsse\sew\().v v16, (s4), t2, v0.t
  readback DST_TCM, span_ * 2
  vsse\sew\().v v8, (s5), t2
  readback DST_SMEM, span_ * 2

  # Indexed, offsets at SEW: repeated random offsets for loads and ordered
  # stores, distinct descending offsets for unordered stores
  li    t2, 0xff & -ebytes_
  vand.vx v16, v8, t2
  vluxei\sew\().v v24, (s2), v16
  vdump v24
  vloxei\sew\().v v24, (s3), v16, v0.t
  vdump v24
  vsoxei\sew\().v v8, (s4), v16
  readback DST_TCM, 256
  vid.v v16
  li    t2, vlmax_ - 1
  vrsub.vx v16, v16, t2
  vsll.vi v16, v16, (ebytes_ >> 1) - (ebytes_ >> 3)
  vsuxei\sew\().v v8, (s5), v16, v0.t
  readback DST_SMEM, span_
  vsuxei\sew\().v v24, (s4), v16
  readback DST_TCM, span_

  # Segments up to eight registers in all
  .if nregs_ == 1
    .irp nf, 2, 3, 4, 5, 6, 7, 8
      segment \sew, \nf
    .endr
    li    t2, 9 * ebytes_
    vlsseg3e\sew\().v v16, (s2), t2, v0.t
    vdump v16, 4
    vssseg2e\sew\().v v16, (s4), t2
    readback DST_TCM, 256
  .elseif nregs_ == 2
    .irp nf, 2, 3, 4
      segment \sew, \nf
    .endr
  .elseif nregs_ == 4
    segment \sew, 2
  .endif

  # Start past element 0, loads and stores
  csrwi vstart, 3
  vle\sew\().v v24, (s3)
  vdump v24
  csrwi vstart, 2
  vse\sew\().v v16, (s4), v0.t
  readback DST_TCM, span_
  csrwi vstart, 1
  li    t2, 5 * ebytes_
  vlse\sew\().v v24, (s2), t2
  vdump v24

  # Fault-only-first: element 3 is past the end of the TCM, so vl is cut to 3
  .if vlmax_ > 3
    li    t1, TCM_END - 3 * ebytes_
    vle\sew\()ff.v v24, (t1)
    csrr  t5, vl
    vdump v24
    vcfg  \sew, \lmul
  .endif
  vle\sew\()ff.v v24, (s2), v0.t
  csrr  t5, vl
  vdump v24
  vload_operands
.endm

  .text
  .globl main
main:
  vload_operands
  li    s2, SRC_TCM
  li    s3, SRC_SMEM
  li    s4, DST_TCM
  li    s5, DST_SMEM

  # Source areas from the operand table, in the TCM and shared memory
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  vse8.v v8, (s2)
  vse8.v v8, (s3)
  addi  t1, s2, 256
  vse8.v v16, (t1)
  addi  t1, s3, 256
  vse8.v v16, (t1)
  addi  t1, s2, 512
  vse8.v v24, (t1)
  addi  t1, s3, 512
  vse8.v v24, (t1)
  addi  t1, s2, 768
  vse8.v v8, (t1)
  addi  t1, s3, 768
  vse8.v v8, (t1)
  addi  t1, s2, 1024
  vse8.v v16, (t1)
  addi  t1, s3, 1024
  vse8.v v16, (t1)
  clear TCM_END - 64, 64

  # Destination areas are read back a dword at a time and are not reset, so
  # they start cleared as in the reference model
  clear DST_TCM, 4096
  clear DST_SMEM, 4096

  each_cfg ls_cfg

  # Whole-register and mask loads and stores
  .irp sew, 8, 16, 32, 64
    vl1re\sew\().v v1, (s2)
    vl2re\sew\().v v2, (s3)
    vl4re\sew\().v v4, (s2)
    vl8re\sew\().v v24, (s3)
    vdump v24, 8
  .endr
  vs1r.v v1, (s4)
  vs2r.v v2, (s5)
  vs4r.v v4, (s4)
  readback DST_TCM, 128
  readback DST_SMEM, 64
  vcfg  8, m1, 5
  vlm.v v1, (s3)
  vdump v1, 1
  vsm.v v1, (s4)
  readback DST_TCM, 32

  # Index width other than SEW
  vcfg  32, m2
  vsetvli t0, a0, e8, mf2, tu, mu
  vid.v v4
  vsll.vi v4, v4, 2
  vsetvli t0, a0, e32, m2, tu, mu
  vluxei8.v v24, (s2), v4
  vdump v24, 2
  vsetvli t0, a0, e16, m1, tu, mu
  vid.v v4
  vsll.vi v4, v4, 3
  vsetvli t0, a0, e64, m4, tu, mu
  vloxei16.v v24, (s3), v4, v0.t
  vdump v24, 4
  vsoxei16.v v24, (s4), v4
  readback DST_TCM, 256
  li    a0, 0
  ret

  vec_data 0x5eed0008
