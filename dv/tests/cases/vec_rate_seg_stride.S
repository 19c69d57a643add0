# ============================================================================
# vec_rate_seg_stride.S : Strided segment rates and a segment store stream
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define SRC_TCM    0x00011000
#define DST_TCM    0x00015000
#define PITCH      96
#define REPS       8
#define START_UP   16
#define OVERHEAD   30

# Each block runs REPS instructions back to back between two mcycle reads,
# with a fence before the second. The limit of a judged block is \cycles per
# instruction (four field elements per cycle, or one register per cycle for
# the unit-stride stream) plus START_UP cycles per instruction and OVERHEAD
# cycles per block. Figure \index is the count over that limit. A block with
# \judge 0 is measured only.
.macro timed index, cycles, judge, insns:vararg
  fence
  csrr  s5, mcycle
  .rept REPS / 2
    .irp insn, \insns
      \insn
    .endr
  .endr
  fence
  csrr  t0, mcycle
  sub   t0, t0, s5
  li    t2, REPS * (\cycles + START_UP) + OVERHEAD
  li    t1, JV_FIGURES
  sd    t0, 8 + 16 * \index(t1)
  sd    t2, 16 + 16 * \index(t1)
  li    t3, \index + 1
  sd    t3, 0(t1)
  .if \judge
    ble   t0, t2, 1f
    li    s4, 2
1:
  .endif
.endm

  .text
  .globl main
main:
  li    s4, 0

  # 6 KiB of operands under the strided loads
  vload_operands
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  li    a5, SRC_TCM
  .rept 8
    .irp reg, v8, v16, v24
      vse8.v \reg, (a5)
      addi  a5, a5, 256
    .endr
  .endr
  fence

  # Segments PITCH bytes apart step three banks, so every four in a row
  # sit in four different banks
  li    a1, SRC_TCM
  li    a2, DST_TCM
  li    t4, PITCH

  # Strided loads, 32, 128 and 32 field elements
  vsetivli t1, 16, e16, m1, tu, mu
  timed 0, 8, 1, "vlsseg2e16.v v8, (a1), t4", "vlsseg2e16.v v16, (a1), t4"
  li    t0, 64
  vsetvli t1, t0, e16, m4, tu, mu
  timed 1, 32, 1, "vlsseg2e16.v v8, (a1), t4", "vlsseg2e16.v v16, (a1), t4"
  vsetivli t1, 8, e32, m1, tu, mu
  timed 2, 8, 1, "vlsseg4e32.v v8, (a1), t4", "vlsseg4e32.v v16, (a1), t4"

  # Strided stores of the same shapes
  vsetivli t1, 16, e16, m1, tu, mu
  timed 3, 8, 1, "vssseg2e16.v v8, (a2), t4", "vssseg2e16.v v16, (a2), t4"
  li    t0, 64
  vsetvli t1, t0, e16, m4, tu, mu
  timed 4, 32, 1, "vssseg2e16.v v8, (a2), t4", "vssseg2e16.v v16, (a2), t4"
  vsetivli t1, 8, e32, m1, tu, mu
  timed 5, 8, 1, "vssseg4e32.v v8, (a2), t4", "vssseg4e32.v v16, (a2), t4"

  # Unit-stride segment store streams of 8 registers each, measured against
  # one register per cycle and nf + 1 reads before the first write
  li    t0, 64
  vsetvli t1, t0, e16, m4, tu, mu
  timed 6, 11, 0, "vsseg2e16.v v8, (a2)", "vsseg2e16.v v16, (a2)"
  vsetivli t1, 16, e32, m2, tu, mu
  timed 7, 13, 0, "vsseg4e32.v v8, (a2)", "vsseg4e32.v v16, (a2)"

  mv    a0, s4
  ret

  vec_data 0x5eed0210
