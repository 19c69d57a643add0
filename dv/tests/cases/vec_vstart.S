# ============================================================================
# vec_vstart.S : Nonzero vstart at every SEW and LMUL
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define SRC_TCM   0x00015000
#define DST_TCM   0x00015800

# Sets vstart just before one instruction, since every vector instruction
# clears it
.macro from start, insn:vararg
  li    t5, \start
  csrw  vstart, t5
  \insn
.endm

# ============================================================================
# Loads and stores
# ============================================================================
# Destinations v24 and v4 (v24 alone at LMUL 8) were last written at another
# SEW, so the elements below vstart are kept across a layout change. Indices
# in v16 are element offsets 0 to 15. Stores are read back word by word.
.macro start_mem sew, lmul, start, second
  from  \start, vle\sew\().v v24, (s2)
  from  \start, vle\sew\().v \second, (s2), v0.t
  li    t2, 3 * (\sew / 8)
  from  \start, vlse\sew\().v v24, (s2), t2, v0.t
  vid.v v16
  vand.vi v16, v16, 15
  .if \sew == 16
    vsll.vi v16, v16, 1
  .elseif \sew == 32
    vsll.vi v16, v16, 2
  .elseif \sew == 64
    vsll.vi v16, v16, 3
  .endif
  from  \start, vluxei\sew\().v \second, (s2), v16
  from  \start, vloxei\sew\().v v24, (s2), v16, v0.t
  .if nregs_ <= 4
    from  \start, vlseg2e\sew\().v v4, (s2), v0.t
  .endif
  from  \start, vse\sew\().v v8, (s3), v0.t
  from  \start, vsse\sew\().v v24, (s3), t2
  readback
.endm

# Memory touched by the strided forms: 768 bytes from either base
#define SPAN_DWORDS 96

# Reads the destination block back into t3
.macro readback
  mv    a5, s3
  li    a6, SPAN_DWORDS
1:
  ld    t3, 0(a5)
  addi  a5, a5, 8
  addi  a6, a6, -1
  bnez  a6, 1b
.endm

# vl is VLMAX - 3 (VLMAX when that is 3 or less). A start past vl must leave
# the destination untouched.
.macro start_cfg sew, lmul
  vcfg  \sew, \lmul
  .if vlmax_ > 3
    .set vl_, vlmax_ - 3
  .else
    .set vl_, vlmax_
  .endif
  .if nregs_ == 8
    start_each \sew, \lmul, v24
  .else
    start_each \sew, \lmul, v4
  .endif
  vload_operands
.endm

.macro start_each sew, lmul, second
  start_mem \sew, \lmul, 1, \second
  start_mem \sew, \lmul, 3, \second
  .if vl_ > 1
    start_mem \sew, \lmul, vl_ - 1, \second
  .endif
  .if vl_ + 1 < vlmax_
    start_mem \sew, \lmul, vl_ + 1, \second
  .endif
  vcfg  \sew, \lmul, 3, ta
  start_mem \sew, \lmul, 2, \second
.endm

# ============================================================================
# Arithmetic
# ============================================================================
# Every OP-V arithmetic instruction is illegal while vstart is not zero. The
# handler records the trap and clears vstart itself, because a trap does not.
.macro start_illegal sew, lmul
  vcfg  \sew, \lmul
  from  1, vadd.vv v24, v8, v16
  from  2, vmacc.vx v24, a1, v8, v0.t
  from  3, vmslt.vv v1, v8, v16
  from  1, vmand.mm v2, v1, v0
  from  4, vredsum.vs v1, v8, v16
  from  1, vmv.x.s a4, v8
  from  2, vslidedown.vi v24, v8, 1
  from  1, vsadd.vv v24, v8, v16
  .if \sew <= 32
    .ifnc \lmul, m8
      from  1, vwadd.vv v16, v8, v12
    .endif
  .endif
  vdump v24
.endm

  .text
  .globl main
main:
  mv    s11, ra
  csrr  s10, mtvec
  la    t0, start_trap
  csrw  mtvec, t0

  # Source block from the operand table
  vload_operands
  li    s2, SRC_TCM
  li    s3, DST_TCM
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  .irp base, s2, s3
    vse8.v v8, (\base)
    addi  t0, \base, 256
    vse8.v v16, (t0)
    addi  t0, \base, 512
    vse8.v v24, (t0)
  .endr

  li    a1, 0x00ff7f80fe010203
  each_cfg start_cfg
  each_cfg start_illegal, m2

  csrw  mtvec, s10
  li    a0, 0
  mv    ra, s11
  ret

# ============================================================================
# Illegal-instruction return
# ============================================================================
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

  vec_data 0x5eed0011
