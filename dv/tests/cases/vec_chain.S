# ============================================================================
# vec_chain.S : Back-to-back dependent vector instructions
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# Loads read the TCM, which answers one 32-byte row per cycle, so a
# consumer follows its producer as closely as the sequencer allows. Stores
# go to a second TCM block, which is read back after each chain, and the
# source block is never written. Both blocks are written before use,
# because the TCM holds no defined value after reset and Spike's memory
# starts at zero.
#define SOURCE_BLOCK 0x00016000
#define STORE_BLOCK  0x00017000

# Reads \count dwords from \base into t3, so stored bytes reach the trace
.macro readback base, count
  li    a5, \base
  li    a6, \count
1:
  ld    t3, 0(a5)
  addi  a5, a5, 8
  addi  a6, a6, -1
  bnez  a6, 1b
.endm

# Dwords of one register group at SEW \sew and the configured vl
.macro group_dwords sew
  .set dwords_, (vlmax_ * \sew / 64)
  .if dwords_ == 0
    .set dwords_, 1
  .endif
.endm

# The three store areas after a unit-stride, a unit-stride and a strided store
.macro readback_stores
  readback STORE_BLOCK, dwords_
  readback STORE_BLOCK + 0x400, dwords_
  readback STORE_BLOCK + 0x800, 2 * dwords_
.endm

# Every chain at SEW \sew and LMUL \lmul with vl = VLMAX - \trim and tail
# policy \pol. \field is the second field of a two-field segment group at
# v8, or blank where the segment would pass eight registers.
.macro chains sew, lmul, field, trim, pol
  vload_operands
  vcfg  \sew, \lmul, \trim, \pol
  group_dwords \sew
  li    t2, \sew / 4

  # Arithmetic into the register a store reads next
  vadd.vv v8, v16, v24
  vse\sew\().v v8, (s2)
  vmul.vx v16, v24, a1
  vse\sew\().v v16, (s3), v0.t
  vsub.vv v24, v8, v16, v0.t
  vsse\sew\().v v24, (s4), t2
  readback_stores

  # Load, arithmetic on it, store of the result
  vle\sew\().v v16, (s0)
  vxor.vv v8, v16, v24
  vse\sew\().v v8, (s2)
  vle\sew\().v v24, (s1), v0.t
  vmacc.vv v8, v24, v16, v0.t
  vse\sew\().v v8, (s3)
  vlse\sew\().v v16, (s0), t2
  vsll.vi v24, v16, 3
  vsse\sew\().v v24, (s4), t2
  readback_stores
  vdump v16, nregs_

  # Reductions of a just-loaded group
  vle\sew\().v v8, (s0)
  vredsum.vs v2, v8, v3
  vle\sew\().v v16, (s1), v0.t
  vredmaxu.vs v4, v16, v5, v0.t
  vle\sew\().v v24, (s0)
  vredxor.vs v6, v24, v24
  vdump v2, 1
  vdump v4, 1
  vdump v6, 1
  .if \sew < 64
    vle\sew\().v v16, (s1)
    vwredsum.vs v2, v16, v3
    vle\sew\().v v24, (s0), v0.t
    vwredsumu.vs v4, v24, v5, v0.t
    vdump v2, 1
    vdump v4, 1
  .endif

  # Slides of a just-computed group
  vadd.vx v8, v16, a1
  vslideup.vi v24, v8, 1
  vdump v24, nregs_
  vsub.vv v8, v24, v16
  vslidedown.vx v16, v8, a2, v0.t
  vdump v16, nregs_
  vmul.vv v24, v8, v16
  vslide1up.vx v8, v24, a3
  vdump v8, nregs_
  vor.vv v16, v8, v24
  vslide1down.vx v24, v16, a4, v0.t
  vse\sew\().v v24, (s2)
  readback STORE_BLOCK, dwords_
  vxor.vv v8, v24, v16
  vslidedown.vi v8, v8, 5
  vdump v8, nregs_

  # Load into a register an older instruction still reads or writes
  vmul.vv v8, v16, v24
  vle\sew\().v v16, (s0)
  vdump v8, nregs_
  vdump v16, nregs_
  vdivu.vv v8, v24, v16
  vle\sew\().v v24, (s1), v0.t
  vdump v8, nregs_
  vdump v24, nregs_
  vadd.vi v16, v8, 7
  vle\sew\().v v16, (s0), v0.t
  vdump v16, nregs_
  vle\sew\().v v8, (s1)
  vse\sew\().v v8, (s2)
  readback STORE_BLOCK, dwords_

  # Masks: a loaded mask used at once, a compare stored at once
  vlm.v v0, (s1)
  vadd.vv v8, v16, v24, v0.t
  vse\sew\().v v8, (s2), v0.t
  vmsltu.vv v1, v8, v24
  vsm.v v1, (s3)
  vmand.mm v2, v1, v0
  vsm.v v2, (s4)
  readback STORE_BLOCK, dwords_
  readback STORE_BLOCK + 0x400, 4
  readback STORE_BLOCK + 0x800, 4

  # Segment fields written by arithmetic, stored, loaded and used
  .ifnb \field
    vload_operands
    vcfg  \sew, \lmul, \trim, \pol
    vadd.vv v8, v16, v24
    vsub.vv \field, v24, v16
    vsseg2e\sew\().v v8, (s2)
    vlseg2e\sew\().v v16, (s0), v0.t
    vadd.vv v8, v16, v24
    vse\sew\().v v8, (s3)
    readback STORE_BLOCK, 2 * dwords_
  readback STORE_BLOCK + 0x400, dwords_
    vdump v16, 2 * nregs_
  .endif
.endm

# Every SEW at LMUL 1 to 8
.macro all_chains trim, pol
  .irp sew, 8, 16, 32, 64
    chains \sew, m1, v9, \trim, \pol
    chains \sew, m2, v10, \trim, \pol
    chains \sew, m4, v12, \trim, \pol
    chains \sew, m8, , \trim, \pol
  .endr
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
  li    s4, STORE_BLOCK + 0x800

  # Source block from the operand table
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
  vse8.v v8, (t1)
  addi  t1, t1, 256
  vse8.v v16, (t1)

  # Store block cleared
  vmv.v.i v8, 0
  mv    t1, s2
  .rept 12
  vse8.v v8, (t1)
  addi  t1, t1, 256
  .endr
  vload_operands

  # Scalar operands of the reductions
  vsetivli t1, 4, e64, m1, tu, mu
  vmv.v.x v3, a1
  vmv.v.x v5, a4

  # Tails kept, then full groups with tail and mask agnostic
  all_chains 3, tu
  all_chains 0, ta

  li    a0, 0
  ret

  vec_data 0xc4a1d0e5
