# ============================================================================
# vec_rate_seg_unchecked.S : Unit-stride segment rates without the range check
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define SPLIT      0x00018000
#define PMP_LOW    ((0x00010000 >> 2) | 0xFFF)
#define PMP_HIGH   ((0x00018000 >> 2) | 0xFFF)
#define CFG_LOCKED 0x9B
#define PMP_CFG    ((CFG_LOCKED << 8) | CFG_LOCKED)
#define REPS       8
#define START_UP   16
#define OVERHEAD   30

# Each block runs REPS instructions back to back between two cycle counter
# reads, with a fence before the second. The limit is \cycles per
# instruction (four field elements per cycle) plus START_UP cycles per
# instruction and OVERHEAD cycles per block. Figure \index is the count
# over that limit.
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

  .text
  .globl main
main:
  li    s4, 0

  # 1 KiB of operands across the split
  vload_operands
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  li    a5, SPLIT - 512
  .irp reg, v8, v16, v24, v8
    vse8.v \reg, (a5)
    addi  a5, a5, 256
  .endr
  fence

  # The TCM is split into two locked PMP entries at SPLIT, which hold in
  # M-mode too, so an access across it fails the core's range check and the
  # VLSU checks its elements. The entries stay until reset.
  li    t0, PMP_LOW
  csrw  pmpaddr0, t0
  li    t0, PMP_HIGH
  csrw  pmpaddr1, t0
  li    t0, PMP_CFG
  csrw  pmpcfg0, t0

  # Loads and stores of 32, 128 and 32 field elements, each across the split
  li    a1, SPLIT - 32
  li    a2, SPLIT - 128
  vsetivli t1, 16, e16, m1, tu, mu
  timed 0, 8, "vlseg2e16.v v8, (a1)", "vlseg2e16.v v16, (a1)"
  timed 3, 8, "vsseg2e16.v v8, (a1)", "vsseg2e16.v v16, (a1)"
  li    t0, 64
  vsetvli t1, t0, e16, m4, tu, mu
  timed 1, 32, "vlseg2e16.v v8, (a2)", "vlseg2e16.v v16, (a2)"
  timed 4, 32, "vsseg2e16.v v8, (a2)", "vsseg2e16.v v16, (a2)"
  vsetivli t1, 8, e32, m1, tu, mu
  timed 2, 8, "vlseg4e32.v v8, (a1)", "vlseg4e32.v v16, (a1)"
  timed 5, 8, "vsseg4e32.v v8, (a1)", "vsseg4e32.v v16, (a1)"

  mv    a0, s4
  ret

  vec_data 0x5eed0217
