# ============================================================================
# vec_seg_fault.S : PMP faults inside segment loads, then resume
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define GUARD_TCM    0x00014800
#define GUARD_SMEM   0x10003400
#define GUARD_DRAM   0x80203400
#define PMP_TCM      ((0x00010000 >> 2) | 0x1FFF)
#define PMP_CODE     ((0x80000000 >> 2) | 0x1FFFFFF)
#define PMP_SMEM     ((0x10000000 >> 2) | 0x3FFFF)
#define CFG_NONE     0x18
#define CFG_RW       0x1B
#define CFG_RWX      0x1F
#define CFG_OTHERS   ((CFG_RW << 24) | (CFG_RWX << 16) | (CFG_RW << 8))
#define PMP_CLOSED   (CFG_OTHERS | CFG_NONE)
#define PMP_OPEN     (CFG_OTHERS | CFG_RW)

# ============================================================================
# Helpers
# ============================================================================
# 2 KiB of operand bytes centred on \guard
.macro fill guard
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  li    a5, \guard - 1024
  .irp reg, v8, v16, v24, v8, v16, v24, v8, v16
    vse8.v \reg, (a5)
    addi  a5, a5, 256
  .endr
.endm

# Segment offsets i * \bytes at index width \eew into v24
.macro offsets eew, emul, bytes
  li    t0, 64
  vsetvli t1, t0, e\eew, \emul, tu, mu
  vid.v v24
  li    t2, \bytes
  vmul.vx v24, v24, t2
.endm

# ============================================================================
# One fault
# ============================================================================
# A no-access NAPOT region starts at \guard (256 bytes, or 8 with \napot 0), and the access runs in
# U-mode with its base in a1 so that field \field of segment \segment is the
# first byte past the guard. The handler checks cause, mtval and vstart,
# opens the region and returns to the same instruction, which resumes at the
# segment. The U-mode ecall after it returns to M-mode.
.macro fault code, guard, cause, segment, field_offset, pitch, config, op, start=0, napot=0x1F
  li    t0, ((\guard) >> 2) | \napot
  csrw  pmpaddr0, t0
  li    t0, PMP_CLOSED
  csrw  pmpcfg0, t0
  li    a1, (\guard) - (\segment) * (\pitch) - (\field_offset)
  li    s3, 0
  li    s4, \cause
  li    s5, \segment
  li    s6, \guard
  li    a0, \code
  la    s9, 2f
  la    t0, 1f
  csrw  mepc, t0
  li    t0, 0x1800
  csrc  mstatus, t0
  mret
1:
  \config
  csrwi vstart, \start
  \op
  ecall
2:
  li    a0, \code + 50
  li    t6, 1
  bne   s3, t6, fail
.endm

# ============================================================================
# Program
# ============================================================================
  .text
  .globl main
main:
  mv    s11, ra
  csrr  s10, mtvec
  la    t0, seg_trap
  csrw  mtvec, t0

  vload_operands
  fill  GUARD_TCM
  fill  GUARD_SMEM
  fill  GUARD_DRAM
  vload_operands

  li    t0, PMP_TCM
  csrw  pmpaddr1, t0
  li    t0, PMP_CODE
  csrw  pmpaddr2, t0
  li    t0, PMP_SMEM
  csrw  pmpaddr3, t0

  # Unit-stride loads
  fault 1, GUARD_TCM, CAUSE_LOAD_ACCESS, 5, 2, 6, \
        "vsetivli t0, 16, e16, m1, tu, mu", "vlseg3e16.v v8, (a1)"
  fault 2, GUARD_SMEM, CAUSE_LOAD_ACCESS, 9, 8, 16, \
        "vsetivli t0, 16, e64, m4, tu, mu", "vlseg2e64.v v8, (a1)"
  fault 3, GUARD_SMEM, CAUSE_LOAD_ACCESS, 0, 5, 7, \
        "vsetivli t0, 14, e8, mf2, ta, mu", "vlseg7e8.v v8, (a1)"
  fault 4, GUARD_TCM, CAUSE_LOAD_ACCESS, 6, 6, 8, \
        "vsetivli t0, 28, e16, m2, tu, mu", "vlseg4e16.v v8, (a1), v0.t", 2
  fault 5, GUARD_SMEM, CAUSE_LOAD_ACCESS, 70, 1, 2, \
        "li t0, 120; vsetvli t0, t0, e8, m4, tu, mu", "vlseg2e8.v v8, (a1)"
  fault 6, GUARD_DRAM, CAUSE_LOAD_ACCESS, 3, 16, 20, \
        "vsetivli t0, 8, e32, m1, tu, mu", "vlseg5e32.v v8, (a1)", 1

  # Guards of 8 bytes inside a 64-byte line
  fault 7, GUARD_SMEM + 24, CAUSE_LOAD_ACCESS, 4, 2, 6, \
        "vsetivli t0, 16, e16, m1, tu, mu", "vlseg3e16.v v8, (a1)", 0, 0
  fault 8, GUARD_DRAM + 40, CAUSE_LOAD_ACCESS, 3, 8, 24, \
        "vsetivli t0, 4, e64, m1, tu, mu", "vlseg3e64.v v8, (a1), v0.t", 1, 0

  # Strided segments
  li    t2, 20
  fault 21, GUARD_DRAM, CAUSE_LOAD_ACCESS, 6, 8, 20, \
        "vsetivli t0, 14, e32, m2, tu, mu", "vlsseg3e32.v v8, (a1), t2, v0.t"
  li    t2, 72
  fault 23, GUARD_TCM, CAUSE_LOAD_ACCESS, 1, 24, 72, \
        "vsetivli t0, 4, e64, m2, tu, mu", "vlsseg4e64.v v8, (a1), t2"

  # Indexed segments
  offsets 16, m2, 4
  fault 31, GUARD_TCM, CAUSE_LOAD_ACCESS, 2, 3, 4, \
        "vsetivli t0, 20, e8, m1, tu, mu", "vluxseg4ei16.v v8, (a1), v24"
  offsets 64, m4, 6
  fault 33, GUARD_DRAM, CAUSE_LOAD_ACCESS, 8, 4, 6, \
        "vsetivli t0, 16, e16, m1, tu, mu", "vloxseg3ei64.v v8, (a1), v24, v0.t"
  csrw  pmpcfg0, zero
  csrw  mtvec, s10
  li    a0, 0
fail:
  csrw  mtvec, s10
  mv    ra, s11
  ret

# ============================================================================
# Trap handler
# ============================================================================
# vstart is written back with its own value, because Spike's log shows a CSR
# only when it is written and the comparison takes vstart from the log.
  .balign 4
seg_trap:
  csrr  t4, mcause
  li    t5, CAUSE_USER_ECALL
  beq   t4, t5, 1f
  addi  s3, s3, 1
  addi  a0, a0, 100
  bne   t4, s4, fail
  csrr  t5, mtval
  addi  a0, a0, 100
  bne   t5, s6, fail
  csrr  t5, vstart
  addi  a0, a0, 100
  bne   t5, s5, fail
  addi  a0, a0, -300
  li    t6, PMP_OPEN
  csrw  pmpcfg0, t6
  csrw  vstart, t5
  mret
1:
  jr    s9

  vec_data 0x5eed0203
