# ============================================================================
# vec_slide.S : Slides at every SEW and LMUL and offset class
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# ============================================================================
# One configuration
# ============================================================================
# Offsets in x registers: a1 small, a2 one, a3 past VLMAX, a4 all ones, t0
# the vl that vcfg set and t3 one less. Slides write v24 from v8 and v16, except the in-place
# slide-downs. Cases alternate tail policy, and every third one runs at
# vl = VLMAX.
.set case_, 0

.macro slide_cfg sew, lmul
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
  li    a3, vlmax_ + 5

  # Slide up
  vslideup.vx v24, v8, a1
  vslideup.vi v24, v16, 1, v0.t
  vslideup.vi v24, v8, 0
  vslideup.vx v24, v16, zero, v0.t
  vslideup.vx v24, v8, t0
  vslideup.vx v24, v16, a3, v0.t
  vslideup.vi v24, v8, 31
  vslideup.vx v24, v16, a4
  addi  t3, t0, -1
  vslideup.vx v24, v8, t3, v0.t

  # Slide down
  vslidedown.vx v24, v8, a1, v0.t
  vslidedown.vi v24, v16, 1
  vslidedown.vi v24, v8, 0, v0.t
  vslidedown.vx v24, v16, t0
  vslidedown.vx v24, v8, a3
  vslidedown.vx v24, v16, a4, v0.t
  vslidedown.vi v24, v8, 31
  vslidedown.vx v24, v16, t3
  vslidedown.vx v16, v16, a2
  vslidedown.vi v16, v16, 5, v0.t

  # Slide by one with a scalar
  vslide1up.vx v24, v8, a5
  vslide1up.vx v24, v16, a6, v0.t
  vslide1up.vx v24, v8, zero
  vslide1down.vx v24, v8, a5, v0.t
  vslide1down.vx v24, v16, a6
  vslide1down.vx v8, v8, a5
  vslide1down.vx v16, v16, a6, v0.t

  # Slides between a producer and a consumer
  vadd.vv v8, v8, v16
  vslidedown.vx v24, v8, a1
  vsub.vv v16, v24, v8
  vslideup.vi v24, v16, 2, v0.t
  vxor.vv v8, v24, v16
  vslide1down.vx v24, v8, a5
  vmv.x.s a7, v24
  vload_operands
.endm

# vl of zero leaves every destination alone
.macro slide_empty sew, lmul
  vsetivli t0, 0, e\sew, \lmul, tu, mu
  vslideup.vx v24, v8, a1
  vslidedown.vx v24, v8, a1
  vslide1up.vx v24, v8, a5
  vslide1down.vx v24, v8, a5, v0.t
.endm

# Slides are illegal while vstart is not zero. The handler records the trap
# and clears vstart itself, because a trap does not.
.macro slide_start sew, lmul
  vcfg  \sew, \lmul
  csrwi vstart, 1
  vslideup.vx v24, v8, a1
  csrwi vstart, 2
  vslidedown.vi v24, v8, 3, v0.t
  csrwi vstart, 3
  vslide1up.vx v24, v8, a5
  csrwi vstart, 1
  vslide1down.vx v24, v8, a6
.endm

  .text
  .globl main
main:
  mv    s11, ra
  csrr  s10, mtvec
  la    t0, start_trap
  csrw  mtvec, t0

  vload_operands
  li    a1, 3
  li    a2, 1
  li    a4, -1
  li    a5, 0x8123456789abcdef
  li    a6, -2
  each_cfg slide_cfg
  slide_empty 8, m1
  slide_empty 16, m8
  slide_empty 32, mf2
  slide_empty 64, m4
  slide_start 8, mf4
  slide_start 16, m2
  slide_start 32, m8
  slide_start 64, m1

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

  vec_data 0x5eed0205
