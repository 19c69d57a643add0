# ============================================================================
# vec_seg_fault_fields.S : Segment accesses that fault inside a segment
# ============================================================================
# march: zve64x

#include "vec_seg_check.h"

#define GUARD_TCM    0x00016800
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
#define TRAP_WORDS   0x00014f00
#define TRAP_CAUSE   (TRAP_WORDS + 0)
#define TRAP_VALUE   (TRAP_WORDS + 8)
#define TRAP_VSTART  (TRAP_WORDS + 16)
#define TRAP_COUNT   (TRAP_WORDS + 24)
#define NEXT_FAULT   (TRAP_WORDS + 32)
#define NEXT_ECALL   (TRAP_WORDS + 40)
#define IMAGE_EXPECT 0x00015800
#define ZERO_FIELDS  0x00015a00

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

# Offsets i * \pitch, or (vl - 1 - i) * \pitch with \reverse, at index EEW
# \eew for \count segments into v24 and INDEX_WORDS
.macro index_offsets eew, emul, count, pitch, reverse
  li    t0, \count
  vsetvli t0, t0, e\eew, \emul, tu, mu
  vid.v v24
  .if \reverse
    li    t1, \count - 1
    vrsub.vx v24, v24, t1
  .endif
  li    t1, \pitch
  vmul.vx v24, v24, t1
  li    a5, INDEX_WORDS
  vse\eew\().v v24, (a5)
.endm

# ============================================================================
# One fault
# ============================================================================
# A no-access NAPOT region of 256 bytes starts at \guard. The store \op of
# v16 upward runs in U-mode from vstart \start with its base in a1 and, for
# a strided store, its stride in t2, so that segment \segment is the first
# to reach the guard, at address \tval. Segment i starts at a1 + i * \step
# (\table zero) or at a1 plus entry i of INDEX_WORDS at index width
# \index_log bytes (log2). The access fault must leave vstart at \segment
# and memory changed only by the active segments below it, whole, so no
# field of the faulting segment or of a later one is written. The region is
# then opened and the store resumed at the segment, after which the active
# segments from \start to \vl - 1 must be in memory. Memory from \low to
# \high (absolute addresses, a multiple of 32 bytes apart) is compared.
.macro fault_store code, guard, base, step, table, index_log, tval, start, segment, vl, sew, lmul, nf, masked, low, high, config, op
  seg_logs \sew, \lmul
  li    t0, ((\guard) >> 2) | 0x1F
  csrw  pmpaddr0, t0
  li    t0, PMP_CLOSED
  csrw  pmpcfg0, t0
  li    a0, \low
  li    a1, EXPECT_MEM
  li    a2, ((\high) - (\low)) / 8
  call  copy_dwords
  li    a5, IMAGE_DATA
  vs8r.v v16, (a5)
  li    t0, TRAP_WORDS
  sd    zero, 24(t0)
  la    t1, 2f
  sd    t1, 32(t0)
  la    t1, 4f
  sd    t1, 40(t0)

  # Store in U-mode
  la    t0, 1f
  csrw  mepc, t0
  li    t0, 0x1800
  csrc  mstatus, t0
  mret
1:
  \config
  li    t1, \start
  csrw  vstart, t1
  li    a1, \base
  li    t2, \step
3:
  \op
  ecall

  # Trap at the segment: cause, address, vstart and memory
2:
  li    s1, TRAP_WORDS
  li    a0, \code
  ld    t0, 24(s1)
  li    t1, 1
  bne   t0, t1, fail
  ld    t0, 0(s1)
  li    t1, CAUSE_STORE_ACCESS
  bne   t0, t1, fail
  li    a0, \code + 1
  ld    t0, 8(s1)
  li    t1, \tval
  bne   t0, t1, fail
  li    a0, \code + 2
  ld    t0, 16(s1)
  li    t1, \segment
  bne   t0, t1, fail
  li    a4, \segment
  call  fault_patch_\code
  li    a0, \low
  li    a1, EXPECT_MEM
  li    a2, ((\high) - (\low)) / 8
  call  same_dwords
  beqz  a0, 5f
  li    a0, \code + 3
  j     fail
5:
  li    a4, \vl
  call  fault_patch_\code

  # Resume at the segment in U-mode with the region open
  li    t0, PMP_OPEN
  csrw  pmpcfg0, t0
  li    t0, \segment
  csrw  vstart, t0
  la    t0, 3b
  csrw  mepc, t0
  li    t0, 0x1800
  csrc  mstatus, t0
  li    a1, \base
  li    t2, \step
  mret

  # Whole store
4:
  li    a0, \low
  li    a1, EXPECT_MEM
  li    a2, ((\high) - (\low)) / 8
  call  same_dwords
  beqz  a0, 5f
  li    a0, \code + 4
  j     fail

  # Reference: segments \start to a4 - 1 from the register image
fault_patch_\code:
  mv    s1, ra
  li    a0, EXPECT_MEM + (\base) - (\low)
  li    a1, \step
  li    a2, \table
  li    t5, \index_log
  li    a3, \start
  .if \masked
    li    a5, MASK_BYTES
  .else
    li    a5, 0
  .endif
  li    a6, sew_log_ - 3
  li    a7, \nf
  li    s8, 32 * regs_
  li    s9, IMAGE_DATA
  li    s10, 1
  call  seg_patch
  mv    ra, s1
  ret
5:
  li    t0, PMP_OPEN
  csrw  pmpcfg0, t0
.endm

# The same for a load \op into v8 upward, with its source also at \mirror
# in the TCM. At the trap vstart must be \segment, the active segments from
# \start below it must be in their registers, and every element that is not
# active or lies below vstart must keep its value. Active elements from the
# faulting segment on are not compared, because RVV 1.0 lets a trapped load
# write them. After the resume the whole load must be in the registers.
# The field registers and the one above them are compared.
.macro fault_load code, guard, mirror, base, step, table, index_log, tval, start, segment, vl, sew, lmul, nf, masked, config, op
  seg_logs \sew, \lmul
  .set checked_, \nf * regs_ + 1
  .if checked_ > 8
    .set checked_, 8
  .endif
  li    t0, ((\guard) >> 2) | 0x1F
  csrw  pmpaddr0, t0
  li    t0, PMP_CLOSED
  csrw  pmpcfg0, t0
  li    a5, IMAGE_OLD
  vs8r.v v8, (a5)
  li    t0, TRAP_WORDS
  sd    zero, 24(t0)
  la    t1, 2f
  sd    t1, 32(t0)
  la    t1, 4f
  sd    t1, 40(t0)

  # Load in U-mode
  la    t0, 1f
  csrw  mepc, t0
  li    t0, 0x1800
  csrc  mstatus, t0
  mret
1:
  \config
  li    t1, \start
  csrw  vstart, t1
  li    a1, \base
  li    t2, \step
3:
  \op
  ecall

  # Trap at the segment: cause, address, vstart and registers
2:
  li    s1, TRAP_WORDS
  li    a0, \code
  ld    t0, 24(s1)
  li    t1, 1
  bne   t0, t1, fail
  ld    t0, 0(s1)
  li    t1, CAUSE_LOAD_ACCESS
  bne   t0, t1, fail
  li    a0, \code + 1
  ld    t0, 8(s1)
  li    t1, \tval
  bne   t0, t1, fail
  li    a0, \code + 2
  ld    t0, 16(s1)
  li    t1, \segment
  bne   t0, t1, fail
  csrw  vstart, zero
  li    a5, IMAGE_NEW
  vs8r.v v8, (a5)
  li    a0, IMAGE_OLD
  li    a1, IMAGE_EXPECT
  li    a2, 32
  call  copy_dwords
  li    a0, \mirror
  li    a1, \step
  li    a2, \table
  li    a3, \start
  li    a4, \segment
  li    s9, IMAGE_EXPECT
  call  fault_lpatch_\code
  li    a0, ZERO_FIELDS
  li    a1, 0
  li    a2, 0
  li    a3, \segment
  li    a4, \vl
  li    s9, IMAGE_EXPECT
  call  fault_lpatch_\code
  li    a0, ZERO_FIELDS
  li    a1, 0
  li    a2, 0
  li    a3, \segment
  li    a4, \vl
  li    s9, IMAGE_NEW
  call  fault_lpatch_\code
  li    a0, IMAGE_EXPECT
  li    a1, IMAGE_NEW
  li    a2, 4 * checked_
  call  same_dwords
  beqz  a0, 5f
  li    a0, \code + 3
  j     fail
5:
  li    a0, \mirror
  li    a1, \step
  li    a2, \table
  li    a3, \start
  li    a4, \vl
  li    s9, IMAGE_OLD
  call  fault_lpatch_\code

  # Resume at the segment in U-mode with the region open
  li    t0, PMP_OPEN
  csrw  pmpcfg0, t0
  li    t0, \segment
  csrw  vstart, t0
  la    t0, 3b
  csrw  mepc, t0
  li    t0, 0x1800
  csrc  mstatus, t0
  li    a1, \base
  li    t2, \step
  mret

  # Whole load
4:
  li    a5, IMAGE_NEW
  vs8r.v v8, (a5)
  li    a0, IMAGE_OLD
  li    a1, IMAGE_NEW
  li    a2, 4 * checked_
  call  same_dwords
  beqz  a0, 5f
  li    a0, \code + 4
  j     fail

  # Reference: segments a3 to a4 - 1 from a0 (stride a1, table a2) into the
  # image at s9
fault_lpatch_\code:
  mv    s1, ra
  li    t5, \index_log
  .if \masked
    li    a5, MASK_BYTES
  .else
    li    a5, 0
  .endif
  li    a6, sew_log_ - 3
  li    a7, \nf
  li    s8, 32 * regs_
  li    s10, 0
  call  seg_patch
  mv    ra, s1
  ret
5:
  li    t0, PMP_OPEN
  csrw  pmpcfg0, t0
.endm

# ============================================================================
# Program
# ============================================================================
  .text
  .globl main
main:
  mv    s11, ra
  csrr  t0, mtvec
  li    t1, TRAP_WORDS
  sd    t0, 48(t1)
  la    t0, fault_trap
  csrw  mtvec, t0

  vload_operands
  fill  GUARD_TCM
  fill  GUARD_SMEM
  fill  GUARD_DRAM
  vload_operands
  mask_copy

  li    t0, PMP_TCM
  csrw  pmpaddr1, t0
  li    t0, PMP_CODE
  csrw  pmpaddr2, t0
  li    t0, PMP_SMEM
  csrw  pmpaddr3, t0
  li    t0, ZERO_FIELDS
  .rept 8
    sd    zero, 0(t0)
    addi  t0, t0, 8
  .endr

  # Loads come first, while the three guard blocks still hold the same
  # bytes, so the TCM block serves as the source of the reference.

  # Strided load, fault on field 2 of segment 5 (e16, nf 3)
  fault_load 90, GUARD_TCM, GUARD_TCM - 5 * 10 - 4, GUARD_TCM - 5 * 10 - 4, 10, 0, 0, \
             GUARD_TCM, 0, 5, 9, 16, m1, 3, 0, \
             "vsetivli t0, 9, e16, m1, tu, mu", "vlsseg3e16.v v8, (a1), t2"

  # Indexed ordered load, masked, from vstart 1, fault on field 3 of
  # segment 6 (e8, nf 5, LMUL 1/2, index EEW 16), from shared memory
  index_offsets 16, m1, 12, 6, 0
  fault_load 100, GUARD_SMEM, GUARD_TCM - 6 * 6 - 3, GUARD_SMEM - 6 * 6 - 3, 0, INDEX_WORDS, 1, \
             GUARD_SMEM, 1, 6, 12, 8, mf2, 5, 1, \
             "vsetivli t0, 12, e8, mf2, tu, mu", "vloxseg5ei16.v v8, (a1), v24, v0.t"

  # Strided load downwards onto the top of the guard, fault on field 0 of
  # segment 4 (e64, nf 3, LMUL 2), from DRAM
  fault_load 110, GUARD_DRAM, GUARD_TCM + 256 - 8 + 4 * 32, GUARD_DRAM + 256 - 8 + 4 * 32, -32, 0, 0, \
             GUARD_DRAM + 256 - 8, 1, 4, 7, 64, m2, 3, 0, \
             "vsetivli t0, 7, e64, m2, tu, mu", "vlsseg3e64.v v8, (a1), t2"

  # Unit-stride load across the guard, fault on field 3 of segment 9
  # (e16, nf 4)
  fault_load 120, GUARD_TCM, GUARD_TCM - 9 * 8 - 6, GUARD_TCM - 9 * 8 - 6, 8, 0, 0, \
             GUARD_TCM, 0, 9, 14, 16, m1, 4, 0, \
             "vsetivli t0, 14, e16, m1, tu, mu", "vlseg4e16.v v8, (a1)"

  # Strided, fault on field 2 of segment 5 (e16, nf 3, gap of 4 bytes)
  fault_store 10, GUARD_TCM, GUARD_TCM - 5 * 10 - 4, 10, 0, 0, GUARD_TCM, \
              0, 5, 9, 16, m1, 3, 0, GUARD_TCM - 64, GUARD_TCM + 64, \
              "vsetivli t0, 9, e16, m1, tu, mu", "vssseg3e16.v v16, (a1), t2"

  # Strided, masked, from vstart 2, fault on field 3 of segment 6 (e32,
  # nf 4, LMUL 2), in shared memory
  fault_store 20, GUARD_SMEM, GUARD_SMEM - 6 * 20 - 12, 20, 0, 0, GUARD_SMEM, \
              2, 6, 11, 32, m2, 4, 1, GUARD_SMEM - 128, GUARD_SMEM + 128, \
              "vsetivli t0, 11, e32, m2, tu, mu", "vssseg4e32.v v16, (a1), t2, v0.t"

  # Strided downwards onto the top of the guard, fault on field 0 of
  # segment 4 with fields 1 and 2 above the guard (e64, nf 3), in DRAM
  fault_store 30, GUARD_DRAM, GUARD_DRAM + 256 - 8 + 4 * 32, -32, 0, 0, GUARD_DRAM + 256 - 8, \
              1, 4, 7, 64, m2, 3, 0, GUARD_DRAM + 256 - 96, GUARD_DRAM + 256 + 160, \
              "vsetivli t0, 7, e64, m2, tu, mu", "vssseg3e64.v v16, (a1), t2"

  # Strided, masked, from vstart 3, 37 segments at e8 and LMUL 4, fault on
  # field 1 of segment 34
  fault_store 40, GUARD_TCM, GUARD_TCM - 34 * 3 - 1, 3, 0, 0, GUARD_TCM, \
              3, 34, 37, 8, m4, 2, 1, GUARD_TCM - 128, GUARD_TCM + 64, \
              "li t0, 37; vsetvli t0, t0, e8, m4, tu, mu", "vssseg2e8.v v16, (a1), t2, v0.t"

  # Indexed unordered, fault on field 1 of segment 2 (e64, nf 2, index
  # EEW 8)
  index_offsets 8, mf8, 4, 24, 0
  fault_store 50, GUARD_TCM, GUARD_TCM - 2 * 24 - 8, 0, INDEX_WORDS, 0, GUARD_TCM, \
              0, 2, 4, 64, m1, 2, 0, GUARD_TCM - 96, GUARD_TCM + 64, \
              "vsetivli t0, 4, e64, m1, tu, mu", "vsuxseg2ei8.v v16, (a1), v24"

  # Indexed ordered, masked, from vstart 1, fault on field 3 of segment 6
  # (e8, nf 5, LMUL 1/2, index EEW 16), in shared memory
  index_offsets 16, m1, 12, 6, 0
  fault_store 60, GUARD_SMEM, GUARD_SMEM - 6 * 6 - 3, 0, INDEX_WORDS, 1, GUARD_SMEM, \
              1, 6, 12, 8, mf2, 5, 1, GUARD_SMEM - 96, GUARD_SMEM + 64, \
              "vsetivli t0, 12, e8, mf2, tu, mu", "vsoxseg5ei16.v v16, (a1), v24, v0.t"

  # Indexed with offsets in reverse onto the top of the guard, fault on
  # field 0 of segment 3 with field 1 above it (e32, nf 2, index EEW 32),
  # in DRAM
  index_offsets 32, m1, 8, 12, 1
  fault_store 70, GUARD_DRAM, GUARD_DRAM + 256 - 4 - 4 * 12, 0, INDEX_WORDS, 2, GUARD_DRAM + 256 - 4, \
              0, 3, 8, 32, m1, 2, 0, GUARD_DRAM + 256 - 96, GUARD_DRAM + 256 + 96, \
              "vsetivli t0, 8, e32, m1, tu, mu", "vsuxseg2ei32.v v16, (a1), v24"

  # Unit-stride across the guard, which fails the core's range check, fault
  # on field 3 of segment 9 (e16, nf 4)
  fault_store 80, GUARD_TCM, GUARD_TCM - 9 * 8 - 6, 8, 0, 0, GUARD_TCM, \
              0, 9, 14, 16, m1, 4, 0, GUARD_TCM - 128, GUARD_TCM + 64, \
              "vsetivli t0, 14, e16, m1, tu, mu", "vsseg4e16.v v16, (a1)"

  csrw  pmpcfg0, zero
  li    a0, 0
fail:
  li    t1, TRAP_WORDS
  ld    t0, 48(t1)
  csrw  mtvec, t0
  mv    ra, s11
  ret

  seg_routines

# ============================================================================
# Trap handler
# ============================================================================
# An access fault is recorded and goes on at NEXT_FAULT, the U-mode ecall
# after the store at NEXT_ECALL, both in M-mode.
  .balign 4
fault_trap:
  li    t6, TRAP_WORDS
  csrr  t4, mcause
  li    t5, CAUSE_USER_ECALL
  bne   t4, t5, 1f
  ld    t5, 40(t6)
  jr    t5
1:
  sd    t4, 0(t6)
  csrr  t5, mtval
  sd    t5, 8(t6)
  csrr  t5, vstart
  sd    t5, 16(t6)
  ld    t5, 24(t6)
  addi  t5, t5, 1
  sd    t5, 24(t6)
  ld    t5, 32(t6)
  jr    t5

  vec_data 0x5eed0214
