# ============================================================================
# vec_chain_xlane.S : Back-to-back pairs through the cross-lane unit
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# Same blocks as vec_chain: loads from the TCM at full rate, stores to a
# cleared second block that is read back after each chain.
#define SOURCE_BLOCK 0x00016000
#define STORE_BLOCK  0x00017000

.macro readback base, count
  li    a5, \base
  li    a6, \count
1:
  ld    t3, 0(a5)
  addi  a5, a5, 8
  addi  a6, a6, -1
  bnez  a6, 1b
.endm

# Every pair at SEW \sew and LMUL \lmul with vl = VLMAX - \trim and tail
# policy \pol. \wide is 2*SEW and \wlmul 2*LMUL, blank where the widening
# pairs do not exist.
.macro pairs sew, lmul, wide, wlmul, trim, pol
  vload_operands
  vcfg  \sew, \lmul, \trim, \pol
  .set dwords_, (vlmax_ * \sew / 64)
  .if dwords_ == 0
    .set dwords_, 1
  .endif
  li    t4, vlmax_ - 1

  # Slides and gathers of a just-loaded group
  vle\sew\().v v16, (s0)
  vslideup.vi v8, v16, 1
  vdump v8, nregs_
  vle\sew\().v v24, (s1), v0.t
  vslidedown.vx v24, v24, a2
  vdump v24, nregs_
  vle\sew\().v v16, (s0)
  vslide1down.vx v8, v16, a4, v0.t
  vdump v8, nregs_
  vand.vx v24, v24, t4
  vle\sew\().v v16, (s1)
  vrgather.vv v8, v16, v24
  vdump v8, nregs_
  vle\sew\().v v16, (s0)
  vrgather.vx v8, v16, a2, v0.t
  vdump v8, nregs_
  vle\sew\().v v16, (s1)
  vcompress.vm v8, v16, v0
  vdump v8, nregs_

  # Cross-lane result read at once by the cross-lane unit and by a store
  vslideup.vi v8, v16, 2
  vslidedown.vi v24, v8, 1
  vdump v24, nregs_
  vredsum.vs v2, v16, v3
  vredxor.vs v4, v24, v2
  vdump v4, 1
  vslide1up.vx v8, v24, a3
  vse\sew\().v v8, (s2)
  readback STORE_BLOCK, dwords_

  # Scalar and mask consumers of a load
  vle\sew\().v v16, (s0)
  vmv.x.s t3, v16
  vlm.v v1, (s1)
  vcpop.m t3, v1
  vlm.v v1, (s0)
  vfirst.m t3, v1, v0.t

  # A compare as the next instruction's mask
  vload_operands
  vcfg  \sew, \lmul, \trim, \pol
  vmslt.vx v0, v16, a1
  vadd.vv v8, v16, v24, v0.t
  vse\sew\().v v8, (s2), v0.t
  readback STORE_BLOCK, dwords_

  # Store and load of the same bytes
  vse\sew\().v v24, (s3)
  vle\sew\().v v8, (s3), v0.t
  vdump v8, nregs_

  # Widening result stored, narrowing of a wide load, narrowing stored
  .ifnb \wide
    vload_operands
    vcfg  \sew, \lmul, \trim, \pol
    vwadd.vv v8, v16, v20
    vse\wide\().v v8, (s2)
    vwmulu.vx v8, v20, a1, v0.t
    vse\wide\().v v8, (s3), v0.t
    readback STORE_BLOCK, 2 * dwords_
    readback STORE_BLOCK + 0x400, 2 * dwords_
    vle\wide\().v v8, (s0)
    vnsra.wx v16, v8, a2
    vse\sew\().v v16, (s2)
    vnsrl.wi v20, v8, 3, v0.t
    vdump v20, nregs_
    readback STORE_BLOCK, dwords_
    vle\sew\().v v16, (s1)
    vwredsum.vs v2, v16, v3
    vmv.x.s t3, v2
  .endif
.endm

.macro all_pairs trim, pol
  pairs 8, m1, 16, m2, \trim, \pol
  pairs 8, m2, 16, m4, \trim, \pol
  pairs 8, m4, 16, m8, \trim, \pol
  pairs 8, m8, , , \trim, \pol
  pairs 16, m1, 32, m2, \trim, \pol
  pairs 16, m2, 32, m4, \trim, \pol
  pairs 16, m4, 32, m8, \trim, \pol
  pairs 16, m8, , , \trim, \pol
  pairs 32, m1, 64, m2, \trim, \pol
  pairs 32, m2, 64, m4, \trim, \pol
  pairs 32, m4, 64, m8, \trim, \pol
  pairs 32, m8, , , \trim, \pol
  pairs 64, m1, , , \trim, \pol
  pairs 64, m2, , , \trim, \pol
  pairs 64, m4, , , \trim, \pol
  pairs 64, m8, , , \trim, \pol
.endm

  .text
  .globl main
main:
  li    a1, 0x7edcba9876543201
  li    a2, 3
  li    a3, -5
  li    a4, 0x5a5a00ff
  li    s0, SOURCE_BLOCK
  li    s1, SOURCE_BLOCK + 0x400
  li    s2, STORE_BLOCK
  li    s3, STORE_BLOCK + 0x400

  # Source block from the operand table, store block cleared
  vload_operands
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  mv    t1, s0
  .rept 2
  vse8.v v8, (t1)
  addi  t1, t1, 256
  vse8.v v16, (t1)
  addi  t1, t1, 256
  vse8.v v24, (t1)
  addi  t1, t1, 256
  .endr
  vmv.v.i v8, 0
  mv    t1, s2
  .rept 8
  vse8.v v8, (t1)
  addi  t1, t1, 256
  .endr

  # Scalar operand of the reductions
  vsetivli t1, 4, e64, m1, tu, mu
  vmv.v.x v3, a1

  all_pairs 3, tu
  all_pairs 0, ta

  li    a0, 0
  ret

  vec_data 0x3b9d2c41
