# ============================================================================
# vec_rate_group.S : Segment, mask, slide and reduction rate limits
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define SRC_TCM    0x00012000
#define DST_TCM    0x00013000
#define REPS       8
#define START_UP   16
#define OVERHEAD   30

# Each block runs REPS instructions back to back between two mcycle reads,
# with a fence before the second so the last one has finished. Its limit is
# one cycle per element group (one vector register) plus START_UP cycles per
# instruction, and OVERHEAD cycles per block for the fence and the counter
# reads. Figure \index is the cycle count over the limit.
.macro timed index, groups, insns:vararg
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
  li    t2, REPS * (\groups + START_UP) + OVERHEAD
  li    t1, JV_FIGURES
  sd    t0, 8 + 16 * \index(t1)
  sd    t2, 16 + 16 * \index(t1)
  li    t3, \index + 1
  sd    t3, 0(t1)
  ble   t0, t2, 1f
  li    s4, 2
1:
.endm

  .text
  .globl main
main:
  li    s4, 0
  vload_operands
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  li    a1, SRC_TCM
  vse8.v v8, (a1)
  addi  a2, a1, 256
  vse8.v v16, (a2)
  li    a2, DST_TCM
  vse8.v v24, (a2)
  fence

  # Segment load and store, 256 bytes in 8 groups
  li    t0, 64
  vsetvli t1, t0, e16, m4, tu, mu
  timed 0, 8, "vlseg2e16.v v8, (a1)", "vlseg2e16.v v16, (a1)"
  timed 1, 8, "vsseg2e16.v v8, (a2)", "vsseg2e16.v v16, (a2)"

  # Reductions, each reading 8 or 4 groups and chained through its scalar
  li    t0, 128
  vsetvli t1, t0, e16, m8, tu, mu
  timed 2, 8, "vredsum.vs v1, v8, v2", "vredsum.vs v2, v16, v1"
  li    t0, 64
  vsetvli t1, t0, e16, m4, tu, mu
  timed 3, 4, "vwredsum.vs v1, v8, v2", "vwredsum.vs v2, v16, v1"

  # Slides writing 8 groups, each from the last one's result
  li    t0, 128
  vsetvli t1, t0, e16, m8, tu, mu
  li    t4, 5
  timed 4, 8, "vslidedown.vx v16, v8, t4", "vslidedown.vx v8, v16, t4"
  timed 5, 8, "vslideup.vx v16, v8, t4", "vslideup.vx v24, v16, t4"

  # Mask load and store of one full group
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  timed 6, 1, "vlm.v v1, (a1)", "vlm.v v2, (a1)"
  timed 7, 1, "vsm.v v1, (a2)", "vsm.v v2, (a2)"

  mv    a0, s4
  ret

  vec_data 0x5eed0209
