# ============================================================================
# vec_seg_fault_store.S : PMP faults inside segment stores, then resume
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

# Mask with elements 0 to \count - 1 inactive and the rest active
.macro low_mask count
  vsetivli t0, 4, e64, m1, tu, mu
  vmv.v.i v0, -1
  li    t0, -1 << \count
  vmv.s.x v0, t0
.endm

# ============================================================================
# Result check
# ============================================================================
# The store data in v16 upward was loaded from byte 256 of the operand table,
# so field f of segment i must equal the table bytes at 256 + f * \group +
# i * \eew / 8. Every active segment from \start to \vl - 1 is compared byte
# by byte with scalar loads, at \pitch bytes per segment from the base.
.macro check code, guard, segment, field_offset, pitch, eew, nf, group, vl, mask, start=0
  li    a0, \code + 200
  li    a1, (\guard) - (\segment) * (\pitch) - (\field_offset)
  la    a2, vec_table + 256
  li    a3, \mask
  li    t3, \start
1:
  li    t4, \vl
  bge   t3, t4, 3f
  srl   t4, a3, t3
  andi  t4, t4, 1
  beqz  t4, 2f
  li    t5, \pitch
  mul   t5, t5, t3
  add   t5, t5, a1
  slli  t6, t3, 0
  .if \eew == 16
    slli  t6, t3, 1
  .elseif \eew == 32
    slli  t6, t3, 2
  .elseif \eew == 64
    slli  t6, t3, 3
  .endif
  add   t6, t6, a2
  .set field_, 0
  .rept \nf
    .set byte_, 0
    .rept \eew / 8
      lbu   t0, field_ * \eew / 8 + byte_(t5)
      lbu   t1, field_ * \group + byte_(t6)
      bne   t0, t1, fail
      .set byte_, byte_ + 1
    .endr
    .set field_, field_ + 1
  .endr
2:
  addi  t3, t3, 1
  j     1b
3:
.endm

#define ALL      -1
#define VEC_MASK 0x5a3cf00f96c3a55a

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

  # Unit-stride stores across the guard
  fault 11, GUARD_TCM, CAUSE_STORE_ACCESS, 3, 8, 16, \
        "vsetivli t0, 8, e32, m1, tu, mu", "vsseg4e32.v v16, (a1), v0.t"
  check 11, GUARD_TCM, 3, 8, 16, 32, 4, 32, 8, VEC_MASK
  fault 12, GUARD_DRAM, CAUSE_STORE_ACCESS, 20, 3, 5, \
        "vsetivli t0, 30, e8, m1, tu, mu", "vsseg5e8.v v16, (a1)"
  check 12, GUARD_DRAM, 20, 3, 5, 8, 5, 32, 30, ALL
  fault 13, GUARD_SMEM, CAUSE_STORE_ACCESS, 2, 32, 64, \
        "vsetivli t0, 4, e64, m1, tu, mu", "vsseg8e64.v v16, (a1)"
  check 13, GUARD_SMEM, 2, 32, 64, 64, 8, 32, 4, ALL
  fault 14, GUARD_TCM, CAUSE_STORE_ACCESS, 10, 4, 8, \
        "vsetivli t0, 14, e32, m2, ta, mu", "vsseg2e32.v v16, (a1), v0.t", 1
  check 14, GUARD_TCM, 10, 4, 8, 32, 2, 64, 14, VEC_MASK, 1
  fault 15, GUARD_SMEM, CAUSE_STORE_ACCESS, 70, 1, 2, \
        "li t0, 120; vsetvli t0, t0, e8, m4, tu, mu", "vsseg2e8.v v16, (a1)"
  check 15, GUARD_SMEM, 70, 1, 2, 8, 2, 128, 120, ALL

  # A guard of 8 bytes inside a 64-byte line
  fault 18, GUARD_SMEM + 24, CAUSE_STORE_ACCESS, 3, 4, 8, \
        "vsetivli t0, 8, e32, m1, tu, mu", "vsseg2e32.v v16, (a1)", 0, 0
  check 18, GUARD_SMEM + 24, 3, 4, 8, 32, 2, 32, 8, ALL

  # Segment k starts at the guard, and vstart or the mask leave nothing below it
  fault 16, GUARD_TCM, CAUSE_STORE_ACCESS, 3, 0, 16, \
        "vsetivli t0, 8, e32, m1, tu, mu", "vsseg4e32.v v16, (a1)", 3
  check 16, GUARD_TCM, 3, 0, 16, 32, 4, 32, 8, ALL, 3
  low_mask 20
  fault 17, GUARD_DRAM, CAUSE_STORE_ACCESS, 20, 0, 5, \
        "vsetivli t0, 30, e8, m1, tu, mu", "vsseg5e8.v v16, (a1), v0.t"
  check 17, GUARD_DRAM, 20, 0, 5, 8, 5, 32, 30, -1 << 20
  vload_operands

  # Strided and indexed stores across the guard
  li    t2, 6
  fault 22, GUARD_SMEM, CAUSE_STORE_ACCESS, 4, 2, 6, \
        "vsetivli t0, 7, e16, mf2, tu, mu", "vssseg2e16.v v16, (a1), t2"
  check 22, GUARD_SMEM, 4, 2, 6, 16, 2, 32, 7, ALL
  offsets 8, mf2, 12
  fault 32, GUARD_SMEM, CAUSE_STORE_ACCESS, 7, 4, 12, \
        "vsetivli t0, 12, e32, m2, tu, mu", "vsoxseg3ei8.v v16, (a1), v24"
  check 32, GUARD_SMEM, 7, 4, 12, 32, 3, 64, 12, ALL
  offsets 32, m1, 10
  fault 34, GUARD_DRAM, CAUSE_STORE_ACCESS, 5, 6, 10, \
        "vsetivli t0, 8, e16, mf2, tu, mu", "vsuxseg5ei32.v v16, (a1), v24", 3
  check 34, GUARD_DRAM, 5, 6, 10, 16, 5, 32, 8, ALL, 3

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

  vec_data 0x5eed0204
