# ============================================================================
# vec_vstart_layout.S : Whole-register and unit accesses from nonzero vstart
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define STORE_BLOCK 0x00017000

# Reads \count dwords from STORE_BLOCK into t3
.macro readback count
  li    a5, STORE_BLOCK
  li    a6, \count
1:
  ld    t3, 0(a5)
  addi  a5, a5, 8
  addi  a6, a6, -1
  bnez  a6, 1b
.endm

# Whole-register store of \n registers from byte \start under SEW \sew,
# LMUL \lmul and vl \avl, over a cleared block
.macro store_from n, start, sew, lmul, avl
  clear_block
  li    a0, \avl
  vsetvli t1, a0, e\sew, \lmul, tu, mu
  vid.v v8
  csrwi vstart, \start
  vs\n\()r.v v8, (s2)
  readback 4 * \n
.endm

# Whole-register load of \n registers at EEW \eew from element \start into
# registers last written at EW \old, under SEW \sew. Every case starts from
# reloaded operands, so a wrong byte of one case does not reach the next.
.macro load_from n, eew, start, old, sew
  vload_operands
  vsetvli t1, zero, e\old, m\n, tu, mu
  vadd.vi v16, v16, 1
  vsetvli t1, zero, e\sew, m1, tu, mu
  csrwi vstart, \start
  vl\n\()re\eew\().v v16, (s0)
  vdump v16, \n
.endm

# Unit-stride load at SEW \sew from element \start into a register last
# written at EW \old, unmasked and masked
.macro unit_from start, old, sew
  vload_operands
  vsetvli t1, zero, e\old, m1, tu, mu
  vadd.vi v20, v20, 1
  vsetvli t1, zero, e\sew, m1, tu, mu
  csrwi vstart, \start
  vle\sew\().v v20, (s0)
  vdump v20, 1
  vsetvli t1, zero, e\old, m1, tu, mu
  vadd.vi v21, v21, 1
  vsetvli t1, zero, e\sew, m1, tu, mu
  csrwi vstart, \start
  vle\sew\().v v21, (s0), v0.t
  vdump v21, 1
.endm

.macro clear_block
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  vmv.v.i v24, 0
  vse8.v v24, (s2)
  addi  t1, s2, 256
  vse8.v v24, (t1)
.endm

  .text
  .globl main
main:
  li    s0, 0x00016000
  li    s2, STORE_BLOCK

  # Load source from the operand table
  vload_operands
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  vse8.v v8, (s0)
  vload_operands

  # Stores
  store_from 1, 2, 64, m1, 4
  store_from 1, 2, 8, m1, 4
  store_from 2, 5, 32, m2, 3
  store_from 4, 2, 64, m4, 7
  store_from 4, 9, 16, m4, 64
  store_from 8, 3, 8, m8, 200
  store_from 8, 2, 64, m8, 32

  # Whole-register loads
  load_from 1, 8, 4, 64, 16
  load_from 1, 8, 4, 8, 8
  load_from 1, 16, 3, 64, 8
  load_from 2, 32, 5, 8, 64
  load_from 4, 64, 1, 16, 32
  load_from 8, 8, 17, 32, 8

  # Unit-stride loads, the same register states
  unit_from 4, 64, 8
  unit_from 3, 8, 64
  unit_from 5, 16, 32

  li    a0, 0
  ret

  vec_data 0x7a5e1a70
