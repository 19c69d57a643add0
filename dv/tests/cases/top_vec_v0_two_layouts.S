# ============================================================================
# top_vec_v0_two_layouts.S : v0 as mask and data in neighbouring accesses
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define TABLE_TCM  0x00012000
#define DST_TCM    0x00013000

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

# v0 stored as data, then used as the mask of the next store. One instruction
# never reads v0 as both, because RVV 1.0 reserves that encoding.
.macro store_cfg sew
  li    t0, 32
  vsetvli t1, t0, e8, m1, tu, mu
  vle8.v v0, (s1)
  vcfg  \sew, m1
  clear DST_TCM, 256
  vse\sew\().v v0, (s2)
  vse\sew\().v v9, (s2), v0.t
  readback DST_TCM, 256
  clear DST_TCM, 256
  li    t2, 2 * (\sew / 8)
  vsse\sew\().v v0, (s2), t2
  addi  t3, s2, \sew / 8
  vsse\sew\().v v9, (t3), t2, v0.t
  readback DST_TCM, 256
.endm

  .text
  .globl main
main:
  vload_operands
  li    s1, TABLE_TCM
  li    s2, DST_TCM

  # Byte table for v0, every value also a valid byte offset
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  vse8.v v8, (s1)

  # Stores, v0 first written at e8, read as e8 to e64 data and as the mask
  .irp sew, 8, 16, 32, 64
    store_cfg \sew
  .endr

  # Indexed loads, v0 as byte offsets and then as the mask
  li    t0, 32
  vsetvli t1, t0, e8, m1, tu, mu
  vle8.v v0, (s1)
  vmv.v.i v16, 0
  vluxei8.v v16, (s1), v0
  vdump v16, 1
  vmv.v.v v1, v0
  vmv.v.i v16, 0
  vluxei8.v v16, (s1), v1, v0.t
  vdump v16, 1

  # The tag of v0 follows the data layout afterwards
  li    t0, 16
  vsetvli t1, t0, e16, m1, tu, mu
  vle8.v v0, (s1)
  clear DST_TCM, 256
  vse16.v v0, (s2)
  vadd.vi v20, v0, 1
  vdump v20, 1
  vmseq.vi v21, v20, 0, v0.t
  vdump v21, 1
  readback DST_TCM, 64

  li    a0, 0
  ret

  vec_data 0x5eed0021
