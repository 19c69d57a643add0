# ============================================================================
# top_vec_early_end_release.S : Readers after loads that end early
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define BASE        0x00014000
#define STRIDE      32
#define GUARD       (BASE + 7 * STRIDE)
#define PMP_GUARD   (GUARD >> 2)
#define PMP_TCM     ((0x00010000 >> 2) | 0x1FFF)
#define PMP_CODE    ((0x80000000 >> 2) | 0x1FFFFFF)
#define CFG_GUARD   0x10
#define CFG_TCM     0x1B
#define CFG_CODE    0x1F
#define TCM_END     0x00020000
#define SMEM_SRC    0x10003000
#define ROLES       (JV_HOST_ARGS + 0x400)

# Every register of the group v8 to v11 starts from a known value
.macro preset
  vsetvli t0, zero, e64, m4, tu, mu
  vmv.v.i v8, -7
.endm

# Readers of every destination register, one at a time and as a group
.macro read_group code
  csrw  vstart, zero
  .irp reg, v8, v9, v10, v11
    vsetivli t0, 4, e64, m1, tu, mu
    vmv.x.s t3, \reg
    vadd.vi v20, \reg, 1
  .endr
  li    t0, 16
  vsetvli t1, t0, e64, m4, tu, mu
  vadd.vi v20, v8, 0
  vdump v20, 4
  vdump v8, 4
.endm

  .text
  .globl main
main:
  mv    s11, ra
  csrr  s10, mtvec
  vload_operands

  # Top of the TCM, which the trimmed load reads, from the operand table
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  li    a1, TCM_END - 256
  vse8.v v24, (a1)

  # Strided source, element i at BASE + 32 i
  li    s0, BASE
  li    t0, 16
  vsetvli t1, t0, e64, m4, tu, mu
  vid.v v4
  vadd.vi v4, v4, 9
  li    t2, STRIDE
  vsse64.v v4, (s0), t2
  li    t0, 64
  vsetvli t1, t0, e64, m8, tu, mu
  li    a1, SMEM_SRC
  vse64.v v24, (a1)
  fence

  # ==========================================================================
  # PMP fault at element 7 of a strided load at LMUL 4
  # ==========================================================================
  la    t0, probe_trap
  csrw  mtvec, t0
  li    t0, PMP_GUARD
  csrw  pmpaddr0, t0
  li    t0, PMP_TCM
  csrw  pmpaddr1, t0
  li    t0, PMP_CODE
  csrw  pmpaddr2, t0
  li    t0, (CFG_CODE << 16) | (CFG_TCM << 8) | CFG_GUARD
  csrw  pmpcfg0, t0
  preset
  la    s9, 1f
  la    t0, user_load
  csrw  mepc, t0
  li    t0, 0x1800
  csrc  mstatus, t0
  mret
1:
  li    a0, 1
  li    t6, CAUSE_LOAD_ACCESS
  bne   s4, t6, fail
  li    a0, 2
  li    t6, 7
  bne   s7, t6, fail
  csrw  pmpcfg0, zero
  csrw  mtvec, s10
  li    a0, 1
  call  pause
  read_group 3

  # ==========================================================================
  # Fault-only-first trim to three elements
  # ==========================================================================
  preset
  li    t0, 16
  vsetvli t1, t0, e64, m4, tu, mu
  li    a1, TCM_END - 3 * 8
  vle64ff.v v8, (a1)
  csrr  t5, vl
  li    a0, 4
  li    t6, 3
  bne   t5, t6, fail
  li    a0, 2
  call  pause
  read_group 5

  # ==========================================================================
  # Fully masked registers, TCM and shared memory
  # ==========================================================================
  vsetivli t0, 1, e64, m1, tu, mu
  li    t0, 0x0f0f
  vmv.s.x v0, t0
  preset
  li    t0, 16
  vsetvli t1, t0, e64, m4, tu, mu
  li    t2, STRIDE
  vlse64.v v8, (s0), t2, v0.t
  li    a0, 3
  call  pause
  read_group 6
  preset
  li    t0, 16
  vsetvli t1, t0, e64, m4, tu, mu
  li    a1, SMEM_SRC
  vle64.v v8, (a1), v0.t
  li    a0, 4
  call  pause
  read_group 7

  # ==========================================================================
  # Segment loads, which fill their fields out of order
  # ==========================================================================
  preset
  vsetivli t0, 4, e64, m1, tu, mu
  vlseg4e64.v v8, (s0)
  li    a0, 5
  call  pause
  read_group 8
  preset
  vsetivli t0, 8, e64, m2, tu, mu
  li    a1, SMEM_SRC
  vlseg2e64.v v8, (a1)
  li    a0, 6
  call  pause
  read_group 9
  preset
  vsetivli t0, 3, e32, m1, tu, mu
  li    t2, 40
  vlsseg4e32.v v8, (a1), t2, v0.t
  li    a0, 7
  call  pause
  read_group 10

  li    a0, 0
fail:
  mv    ra, s11
  ret

# Checkpoint a0. A tile whose role word is set reports it as its progress
# and waits until the testbench's go word reaches it.
pause:
  csrr  t0, mhartid
  slli  t0, t0, 6
  li    t1, ROLES
  add   t1, t1, t0
  ld    t2, 0(t1)
  beqz  t2, 2f
  sd    a0, 16(t1)
1:
  ld    t2, 24(t1)
  blt   t2, a0, 1b
2:
  ret

  .balign 4
probe_trap:
  csrr  s4, mcause
  csrr  s5, mtval
  csrr  s6, mepc
  csrr  s7, vstart
  jr    s9

user_load:
  li    t0, 16
  vsetvli t1, t0, e64, m4, tu, mu
  li    t2, STRIDE
  vlse64.v v8, (s0), t2
  ecall

  vec_data 0x5eed0104
