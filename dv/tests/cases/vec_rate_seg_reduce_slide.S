# ============================================================================
# vec_rate_seg_reduce_slide.S : Segment load, reduction and slide rates
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define TCM_SRC     0x00012000
#define TCM_END     0x00020000
#define ROLES       (JV_HOST_ARGS + 0x400)
#define REPS        8

# A tile whose role word is set reads the cycle counter around each loop and
# publishes the count as a figure. The other tile runs the same instructions
# without the counter reads, so its trace can be compared with Spike.
.macro time_start
  beqz  s7, 1f
  csrr  s5, mcycle
1:
.endm

.macro time_end index
  fence
  beqz  s7, 1f
  csrr  t0, mcycle
  sub   t0, t0, s5
  li    t1, JV_FIGURES
  sd    t0, 8 + 16 * \index(t1)
  li    t2, REPS
  sd    t2, 16 + 16 * \index(t1)
  li    t2, \index + 1
  sd    t2, 0(t1)
1:
.endm

# Segment load whose segment \segment starts at the end of the TCM. The
# trap leaves vstart at the segment and the fields below it written. Active
# elements past the fault may be overwritten (RVV 1.0 section 7), so only
# the elements below vstart of each field register are stored and compared.
.macro seg_fault op, eew, lmul, vl, segment, bytes, code, fields:vararg
  vload_operands
  vsetivli t0, \vl, e\eew, \lmul, tu, mu
  la    s9, 1f
  li    a1, TCM_END - \segment * \bytes
  \op
1:
  li    a0, \code
  li    t6, CAUSE_LOAD_ACCESS
  bne   s4, t6, fail
  li    a0, \code + 1
  li    t6, \segment
  bne   s6, t6, fail
  li    a0, \code + 2
  li    t6, TCM_END
  bne   s5, t6, fail
  csrw  vstart, zero
  vsetivli t0, \segment, e\eew, \lmul, tu, mu
  li    a5, VEC_DUMP_ADDR
  .irp reg, \fields
    vse\eew\().v \reg, (a5)
    addi  a5, a5, 64
  .endr
  readback VEC_DUMP_ADDR, 256
.endm

.macro readback base, bytes
  li    a5, \base
  li    a6, (\bytes) / 8
2:
  ld    t3, 0(a5)
  addi  a5, a5, 8
  addi  a6, a6, -1
  bnez  a6, 2b
.endm

  .text
  .globl main
main:
  mv    s11, ra
  csrr  s10, mtvec
  csrr  t0, mhartid
  slli  t0, t0, 6
  li    s8, ROLES
  add   s8, s8, t0
  ld    s7, 0(s8)

  # 2 KiB of operands in the TCM
  vload_operands
  li    t0, 256
  vsetvli t1, t0, e8, m8, tu, mu
  li    a1, TCM_SRC
  .irp reg, v8, v16, v24, v8, v16, v24, v8, v16
    vse8.v \reg, (a1)
    addi  a1, a1, 256
  .endr
  li    a1, TCM_END - 256
  vse8.v v24, (a1)
  fence

  # ==========================================================================
  # vlseg2e16.v at LMUL 4 from the TCM
  # ==========================================================================
  li    t0, 64
  vsetvli t1, t0, e16, m4, tu, mu
  li    a1, TCM_SRC
  li    s3, REPS
  time_start
2:
  vlseg2e16.v v8, (a1)
  addi  a1, a1, 256
  addi  s3, s3, -1
  bnez  s3, 2b
  time_end 0
  vdump v8, 8

  # ==========================================================================
  # vredsum.vs at LMUL 8, SEW 16
  # ==========================================================================
  vload_operands
  li    t0, 128
  vsetvli t1, t0, e16, m8, tu, mu
  li    s3, REPS
  time_start
2:
  vredsum.vs v1, v8, v2
  vredsum.vs v3, v16, v1
  addi  s3, s3, -2
  bnez  s3, 2b
  time_end 1
  vdump v1, 1
  vdump v3, 1

  # ==========================================================================
  # vslidedown.vx at LMUL 8, SEW 16
  # ==========================================================================
  li    t0, 128
  vsetvli t1, t0, e16, m8, tu, mu
  li    s3, REPS
  li    t4, 5
  time_start
2:
  vslidedown.vx v16, v8, t4
  vslidedown.vx v24, v16, t4
  addi  s3, s3, -2
  bnez  s3, 2b
  time_end 2
  vdump v24, 8

  # ==========================================================================
  # Faults inside segment loads
  # ==========================================================================
  la    t0, probe_trap
  csrw  mtvec, t0
  seg_fault "vlseg3e16.v v8, (a1)", 16, m1, 16, 5, 6, 1, v8, v9, v10
  seg_fault "vlseg2e64.v v8, (a1)", 64, m2, 8, 6, 16, 4, v8, v10
  li    t2, 24
  seg_fault "vlsseg4e32.v v8, (a1), t2", 32, m1, 8, 3, 24, 7, v8, v9, v10, v11
  csrw  mtvec, s10

  li    a0, 0
fail:
  csrw  mtvec, s10
  mv    ra, s11
  ret

  .balign 4
probe_trap:
  csrr  s4, mcause
  csrr  s5, mtval
  csrr  s6, vstart
  jr    s9

  vec_data 0x5eed0105
