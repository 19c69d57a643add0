# ============================================================================
# top_vec_masked_behind_stores.S : Masked accesses queued behind DRAM stores
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define DRAM_FILL   0x80100000
#define DRAM_SRC    0x80120000
#define DRAM_DST    0x80140000
#define FILL_STRIDE 64

# Sixteen strided DRAM stores hold every remote request slot
.macro fill ofs
  li    t0, 16
  vsetvli t1, t0, e64, m4, tu, mu
  li    t2, FILL_STRIDE
  li    a1, DRAM_FILL + \ofs
  vsse64.v v24, (a1), t2
.endm

# A masked load and a masked store wait for a request slot while younger
# instructions rewrite v0 and the store data. Both must use the values
# they had at dispatch.
.macro masked_case sew, lmul, ofs, code
  vload_operands
  fill  \ofs
  vcfg  \sew, \lmul, 1
  li    a1, DRAM_SRC + \ofs
  li    a2, DRAM_DST + \ofs
  vle\sew\().v v16, (a1), v0.t
  vmsltu.vv v0, v8, v24
  vse\sew\().v v8, (a2), v0.t
  vmsleu.vv v0, v24, v16
  vadd.vi v8, v8, 5
  fence
  vdump v16
  vle\sew\().v v16, (a2)
  vdump v16
.endm

  .text
  .globl main
main:
  # Source words in DRAM
  vload_operands
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  li    a1, DRAM_SRC
  .rept 8
    vse8.v v16, (a1)
    addi  a1, a1, 256
  .endr
  fence

  masked_case 64, m1, 0x000, 1
  masked_case 64, m2, 0x100, 2
  masked_case 32, m4, 0x200, 3
  masked_case 16, m8, 0x400, 4
  masked_case 8, m2, 0x600, 5
  li    a0, 0
  ret

  vec_data 0x5eed0103
