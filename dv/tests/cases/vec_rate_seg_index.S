# ============================================================================
# vec_rate_seg_index.S : Indexed segment load and store rates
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
# with a fence before the second. The limit is \cycles per instruction (four
# field elements per cycle) plus START_UP cycles per instruction and
# OVERHEAD cycles per block. Figure \index is the count over that limit.
.macro timed index, cycles, insns:vararg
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
  ble   t0, t2, 1f
  li    s4, 2
1:
.endm

# 16-bit offsets i * PITCH into v24 for \count segments
.macro offsets count, emul
  li    t0, \count
  vsetvli t1, t0, e16, \emul, tu, mu
  vid.v v24
  li    t2, PITCH
  vmul.vx v24, v24, t2
.endm

  .text
  .globl main
main:
  li    s4, 0

  # 6 KiB of operands under the indexed loads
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
  offsets 64, m4

  # Indexed loads, 32, 128, 32 and 64 field elements
  vsetivli t1, 16, e16, m1, tu, mu
  timed 0, 8, "vluxseg2ei16.v v8, (a1), v24", "vluxseg2ei16.v v16, (a1), v24"
  li    t0, 64
  vsetvli t1, t0, e16, m4, tu, mu
  timed 1, 32, "vluxseg2ei16.v v8, (a1), v24", "vluxseg2ei16.v v16, (a1), v24"
  vsetivli t1, 8, e32, m1, tu, mu
  timed 2, 8, "vluxseg4ei16.v v8, (a1), v24", "vluxseg4ei16.v v16, (a1), v24"
  vsetivli t1, 16, e32, m2, tu, mu
  timed 3, 16, "vluxseg4ei16.v v8, (a1), v24", "vluxseg4ei16.v v16, (a1), v24"

  # Indexed stores of the same shapes
  vsetivli t1, 16, e16, m1, tu, mu
  timed 4, 8, "vsuxseg2ei16.v v8, (a2), v24", "vsuxseg2ei16.v v16, (a2), v24"
  li    t0, 64
  vsetvli t1, t0, e16, m4, tu, mu
  timed 5, 32, "vsuxseg2ei16.v v8, (a2), v24", "vsuxseg2ei16.v v16, (a2), v24"
  vsetivli t1, 8, e32, m1, tu, mu
  timed 6, 8, "vsuxseg4ei16.v v8, (a2), v24", "vsuxseg4ei16.v v16, (a2), v24"
  vsetivli t1, 16, e32, m2, tu, mu
  timed 7, 16, "vsuxseg4ei16.v v8, (a2), v24", "vsuxseg4ei16.v v16, (a2), v24"

  mv    a0, s4
  ret

  vec_data 0x5eed0211
