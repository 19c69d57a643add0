# ============================================================================
# vec_reduce.S : Integer and widening reductions with overlapping operands
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# ============================================================================
# One configuration
# ============================================================================
# Sources v8 and v16 with the scalar in v16, v8 or, at single width, a
# register inside the source group. A widening scalar inside the group would
# read one register at two EEWs, which RVV 1.0 reserves, and so would v0 as
# the scalar of a masked reduction. Destinations are v1 and v2, the first
# register of the source group, a register inside it and, masked, v0. Cases
# alternate tail policy, and every third one runs at vl = VLMAX.
.set case_, 0

.macro reduce_cfg sew, lmul
  .set case_, case_ + 1
  .set trim_, 3
  .if case_ % 3 == 0
    .set trim_, 0
  .endif
  .if case_ % 2
    vcfg  \sew, \lmul, trim_, ta
  .else
    vcfg  \sew, \lmul, trim_
  .endif

  # Every single-width reduction, unmasked and masked
  .irp op, vredsum, vredand, vredor, vredxor, vredminu, vredmin, vredmaxu, vredmax
    vop   \op, vs, v1, v8, v16
    vop   \op, vs, v2, v16, v8, v0.t
  .endr

  # Scalar and destination inside the source group
  vredsum.vs v9, v8, v9
  vredmax.vs v16, v16, v17, v0.t
  vredminu.vs v8, v8, v8
  vredxor.vs v1, v16, v0
  vredor.vs v0, v8, v16, v0.t
  vload_operands

  # Reductions between a producer and a consumer
  vcfg  \sew, \lmul, trim_
  vadd.vv v8, v8, v16
  vredmaxu.vs v1, v8, v16
  vmv.x.s a7, v1
  vredsum.vs v16, v16, v1, v0.t
  vredand.vs v2, v16, v8
  vmv.x.s a7, v2
  vload_operands
  vcfg  \sew, \lmul, trim_

  # Widening sums
  .if \sew <= 32
    vwredsum.vs v1, v8, v16
    vwredsumu.vs v2, v16, v8, v0.t
    vwredsumu.vs v3, v8, v3
    vwredsum.vs v8, v8, v3, v0.t
    vwredsumu.vs v17, v16, v2
    vwredsum.vs v2, v8, v0
    vwredsumu.vs v0, v16, v8, v0.t
    vload_operands
  .endif
.endm

# A fully masked reduction and one at vl = 0 return the scalar or nothing
.macro reduce_empty sew, lmul
  vsetivli t0, 4, e64, m1, tu, mu
  vmv.v.i v0, 0
  vcfg  \sew, \lmul
  vredsum.vs v1, v8, v16, v0.t
  vredmin.vs v2, v16, v8, v0.t
  .if \sew <= 32
    vwredsumu.vs v3, v8, v16, v0.t
  .endif
  vsetivli t0, 0, e\sew, \lmul, tu, mu
  vredmaxu.vs v1, v16, v8
  .if \sew <= 32
    vwredsum.vs v2, v8, v16
  .endif
  vload_operands
.endm

# Reductions are illegal while vstart is not zero, as in Spike. The handler
# records the trap and clears vstart itself, because a trap does not.
.macro reduce_start sew, lmul
  vcfg  \sew, \lmul
  csrwi vstart, 1
  vredsum.vs v1, v8, v16
  csrwi vstart, 2
  vredand.vs v2, v8, v16, v0.t
  .if \sew <= 32
    csrwi vstart, 3
    vwredsumu.vs v3, v16, v8
  .endif
.endm

  .text
  .globl main
main:
  mv    s11, ra
  csrr  s10, mtvec
  la    t0, start_trap
  csrw  mtvec, t0

  vload_operands
  each_cfg reduce_cfg
  reduce_empty 8, m2
  reduce_empty 16, mf2
  reduce_empty 32, m8
  reduce_empty 64, m1
  reduce_start 8, m8
  reduce_start 16, m1
  reduce_start 32, mf2
  reduce_start 64, m4

  csrw  mtvec, s10
  li    a0, 0
  mv    ra, s11
  ret

  .balign 4
start_trap:
  csrr  s4, mcause
  csrr  s5, mtval
  csrr  s6, mepc
  csrr  s7, vstart
  csrw  vstart, zero
  addi  s6, s6, 4
  csrw  mepc, s6
  mret

  vec_data 0x5eed0206
