# ============================================================================
# vec_reserved_trap.S : Reserved vector register overlaps trap
# ============================================================================
# march: zve64x

#include "vec_test.h"

#define SNAP_BEFORE  0x00016000
#define SNAP_AFTER   0x00016400
#define MEM_OPERAND  0x00017000

# ============================================================================
# Case macros
# ============================================================================
.macro cfg sew, lmul, avl
  li    t0, \avl
  vsetvli t0, t0, e\sew, \lmul, tu, mu
.endm

.macro save_regs base
  li    a5, \base
  vs8r.v v0, (a5)
  addi  a5, a5, 256
  vs8r.v v8, (a5)
  addi  a5, a5, 256
  vs8r.v v16, (a5)
  addi  a5, a5, 256
  vs8r.v v24, (a5)
.endm

# The instruction must trap as illegal with mtval holding its bits, and leave
# vstart and all 32 registers as they were. Failure code: 8 * code + check.
.macro reserved code, start, insn:vararg
  save_regs SNAP_BEFORE
  mv    t5, s8
  csrwi vstart, \start
100:
  \insn
  csrr  t4, vstart
  li    a0, 8 * \code + 1
  addi  t6, t5, 1
  bne   s8, t6, fail
  li    a0, 8 * \code + 2
  li    t6, CAUSE_ILLEGAL_INSTR
  bne   s4, t6, fail
  li    a0, 8 * \code + 3
  la    t6, 100b
  bne   s6, t6, fail
  li    a0, 8 * \code + 4
  lwu   t6, 0(t6)
  bne   s5, t6, fail
  li    a0, 8 * \code + 5
  li    t6, \start
  bne   s7, t6, fail
  bne   t4, t6, fail
  csrwi vstart, 0
  save_regs SNAP_AFTER
  li    a0, 8 * \code + 6
  li    a5, SNAP_BEFORE
  li    a6, SNAP_AFTER
  li    a7, 128
1:
  ld    t3, 0(a5)
  ld    t4, 0(a6)
  bne   t3, t4, fail
  addi  a5, a5, 8
  addi  a6, a6, 8
  addi  a7, a7, -1
  bnez  a7, 1b
.endm

# The neighbour without the overlap must not trap
.macro legal code, insn:vararg
  mv    t5, s8
  \insn
  li    a0, 8 * \code + 7
  bne   s8, t5, fail
.endm

# ============================================================================
# Program
# ============================================================================
  .text
  .globl main
main:
  mv    s11, ra
  csrr  s10, mtvec
  la    t0, record_trap
  csrw  mtvec, t0
  li    s8, 0
  csrwi vstart, 0

  # Operands in every register
  vload_operands
  vsetvli t0, zero, e64, m1, tu, mu
  vmv.v.v v1, v9
  vmv.v.v v2, v10
  vmv.v.v v3, v11
  vmv.v.v v4, v12
  vmv.v.v v5, v13
  vmv.v.v v6, v14
  vmv.v.v v7, v15
  li    a1, MEM_OPERAND
  li    a2, 3

  # Wide vs2 read with vs1 inside it
  cfg   16, m1, 15
  reserved 1, 0, vwadd.wv v4, v8, v9
  legal    1, vwadd.wv v4, v8, v10
  reserved 2, 0, vnsrl.wv v2, v8, v9
  legal    2, vnsrl.wv v2, v8, v10
  cfg   16, m2, 30
  reserved 3, 0, vwadd.wv v4, v8, v10
  reserved 4, 0, vwaddu.wv v4, v8, v8
  legal    4, vwaddu.wv v4, v8, v12

  # Widening reduction with vs1 inside vs2
  cfg   16, m1, 15
  reserved 5, 0, vwredsum.vs v1, v8, v8
  legal    5, vwredsum.vs v1, v8, v9
  cfg   16, m2, 30
  reserved 6, 0, vwredsumu.vs v1, v8, v9
  legal    6, vwredsumu.vs v1, v8, v10

  # v0 as data and as mask
  cfg   32, m1, 7
  reserved 7, 0, vadd.vv v2, v0, v4, v0.t
  legal    7, vadd.vv v2, v1, v4, v0.t
  reserved 8, 0, vsub.vv v2, v4, v0, v0.t
  legal    8, vsub.vv v2, v4, v1, v0.t
  reserved 9, 0, vmerge.vvm v2, v0, v4, v0
  legal    9, vmerge.vvm v2, v1, v4, v0
  reserved 10, 0, vadc.vvm v2, v4, v0, v0
  legal    10, vadc.vvm v2, v4, v1, v0
  reserved 11, 0, vmadc.vvm v2, v0, v4, v0
  legal    11, vmadc.vvm v2, v1, v4, v0
  reserved 12, 0, vredsum.vs v1, v0, v2, v0.t
  legal    12, vredsum.vs v1, v3, v2, v0.t
  reserved 13, 0, vredsum.vs v1, v2, v0, v0.t
  legal    13, vredsum.vs v1, v2, v3, v0.t
  reserved 14, 0, vmseq.vv v1, v0, v2, v0.t
  legal    14, vmseq.vv v1, v3, v2, v0.t

  # Index read at EEW 16 over data read at SEW 32
  reserved 15, 0, vrgatherei16.vv v4, v8, v8
  legal    15, vrgatherei16.vv v4, v8, v9

  # Masked destination over v0
  reserved 16, 0, vadd.vv v0, v2, v4, v0.t
  legal    16, vadd.vv v1, v2, v4, v0.t
  reserved 17, 0, vadc.vvm v0, v2, v4, v0
  legal    17, vadc.vvm v1, v2, v4, v0
  reserved 18, 0, vmsbf.m v0, v4, v0.t
  legal    18, vmsbf.m v1, v4, v0.t

  # Mask or scalar results may overwrite v0 under a mask
  legal    19, vmseq.vv v0, v2, v4, v0.t
  legal    20, vredsum.vs v0, v2, v3, v0.t
  vload_operands
  cfg   32, m1, 7

  # Memory forms, two with vstart held at 1
  vmv.v.i v2, 0
  reserved 21, 1, vluxei32.v v4, (a1), v0, v0.t
  legal    21, vluxei32.v v4, (a1), v2, v0.t
  reserved 22, 1, vle32.v v0, (a1), v0.t
  legal    22, vle32.v v1, (a1), v0.t
  reserved 23, 0, vsuxei8.v v4, (a1), v4
  vand.vi v5, v5, 12
  legal    23, vsuxei8.v v4, (a1), v5

  # Widening destination over a narrow source
  cfg   16, m1, 15
  reserved 24, 0, vwadd.vv v4, v4, v6
  legal    25, vwadd.vv v4, v2, v6
  reserved 26, 0, vwadd.wv v4, v8, v4
  legal    27, vwadd.wv v4, v4, v6
  cfg   8, mf2, 15
  reserved 28, 0, vwadd.vv v4, v4, v6
  legal    28, vwadd.vv v4, v5, v6

  # Extension destination over its source
  cfg   32, m4, 31
  reserved 29, 0, vzext.vf2 v8, v8
  legal    29, vzext.vf2 v8, v10
  cfg   32, m1, 7
  reserved 30, 0, vsext.vf4 v4, v4
  legal    30, vsext.vf4 v4, v5

  # Narrowing destination outside the lowest part of its source
  cfg   16, m1, 15
  reserved 31, 0, vnsrl.wi v5, v4, 3
  cfg   16, m2, 30
  reserved 32, 0, vnsrl.wv v10, v8, v12
  reserved 33, 0, vmseq.vv v9, v8, v12

  # Permutation and mask destinations over their sources
  cfg   32, m1, 7
  reserved 34, 0, vrgather.vv v4, v4, v8
  reserved 35, 0, vrgather.vv v4, v8, v4
  legal    35, vrgather.vv v4, v6, v8
  reserved 36, 0, vslideup.vx v4, v4, a2
  legal    36, vslideup.vx v4, v6, a2
  reserved 37, 0, vslide1up.vx v4, v4, a2
  legal    37, vslide1up.vx v4, v6, a2
  reserved 38, 0, vcompress.vm v4, v4, v0
  legal    38, vcompress.vm v4, v6, v0
  reserved 39, 0, viota.m v4, v4
  legal    39, viota.m v4, v6
  reserved 40, 0, vmsbf.m v4, v4
  legal    40, vmsbf.m v4, v6

  # Legal overlaps of a destination and a source of another EEW, tail
  # undisturbed. They come last because a wrong result stops the trace
  # monitor, and each is dumped so that the next read checks its value.
  cfg   16, m1, 15
  legal    24, vwadd.vv v4, v5, v6
  vdump v4, 2
  legal    26, vwadd.wv v4, v8, v5
  vdump v4, 2
  legal    31, vnsrl.wi v4, v4, 3
  vdump v4, 2
  cfg   16, m2, 30
  legal    32, vnsrl.wv v8, v8, v12
  vdump v8, 4
  legal    33, vmseq.vv v8, v8, v12
  vdump v8, 2

  csrw  mtvec, s10
  li    a0, 0
fail:
  csrwi vstart, 0
  mv    ra, s11
  ret

# Records the trap and resumes after the instruction. It uses s registers
# only, so the case code keeps its temporaries.
  .balign 4
record_trap:
  csrr  s4, mcause
  csrr  s5, mtval
  csrr  s6, mepc
  csrr  s7, vstart
  addi  s8, s8, 1
  addi  s3, s6, 4
  csrw  mepc, s3
  mret

  vec_data 0x5eed0177
