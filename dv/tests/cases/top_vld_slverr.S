# ============================================================================
# top_vld_slverr.S : Vector loads from DRAM answered with SLVERR
# ============================================================================
# march: zve64x

#include "vec_test.h"

# The list line gives +axi_err=00200140:00200180, so the 64-byte line at
# ERR_LINE answers SLVERR. Nothing is ever stored there.
#define DATA_BASE    0x80200000
#define ERR_LINE     0x80200140
#define ERR_ELEMENT  5
#define STRIDE       64
#define CSR_BUSERR_ADDR   0x7C0
#define CSR_BUSERR_CAUSE  0x7C1
#define BUSERR_VLOAD      2

  .text
  .globl main
main:
  mv    s11, ra
  csrr  s10, mtvec
  la    t0, record_trap
  csrw  mtvec, t0
  li    s8, 0
  csrw  CSR_BUSERR_CAUSE, zero

  # Word i + 1 at DATA_BASE + 64 i, skipping the error line
  li    s0, DATA_BASE
  li    t1, 0
  li    t2, 8
1:
  li    t3, ERR_ELEMENT
  beq   t1, t3, 2f
  slli  t3, t1, 6
  add   t3, t3, s0
  addi  t4, t1, 1
  sw    t4, 0(t3)
2:
  addi  t1, t1, 1
  bne   t1, t2, 1b
  fence

  # ==========================================================================
  # Strided load: held until its check report. An error that returns before
  # the report is a precise fault, and one that returns after it a bus error
  # with the failed element written as zero. Either outcome is checked whole.
  # ==========================================================================
  li    t0, 8
  vsetvli t1, t0, e32, m1, tu, mu
  vmv.v.i v2, -1
  li    t2, STRIDE
  la    s9, strided_resume
strided_load:
  vlse32.v v2, (s0), t2
  fence
  li    a0, 1
  csrr  t3, CSR_BUSERR_CAUSE
  andi  t3, t3, 3
  li    t6, BUSERR_VLOAD
  bne   t3, t6, fail
  li    a0, 2
  csrr  t3, CSR_BUSERR_ADDR
  li    t6, ERR_LINE
  bne   t3, t6, fail
  csrw  CSR_BUSERR_CAUSE, zero

  # Every element loaded except the failed one, which reads zero
  li    t1, 0
  li    t2, 8
5:
  vslidedown.vx v3, v2, t1
  vmv.x.s t3, v3
  addi  t4, t1, 1
  li    t5, ERR_ELEMENT
  bne   t1, t5, 6f
  li    t4, 0
6:
  li    a0, 14
  bne   t3, t4, fail
  addi  t1, t1, 1
  bne   t1, t2, 5b
  j     unit_stride

strided_resume:
  li    a0, 3
  li    t6, CAUSE_LOAD_ACCESS
  bne   s4, t6, fail
  li    a0, 4
  la    t6, strided_load
  bne   s6, t6, fail
  li    a0, 5
  li    t6, ERR_LINE
  bne   s5, t6, fail
  li    a0, 6
  li    t6, ERR_ELEMENT
  bne   s7, t6, fail
  li    a0, 7
  csrr  t3, CSR_BUSERR_CAUSE
  bnez  t3, fail

  # Elements below the fault loaded, the rest untouched
  csrw  vstart, zero
  li    t0, 8
  vsetvli t1, t0, e32, m1, tu, mu
  li    t1, 0
  li    t2, 8
3:
  vslidedown.vx v3, v2, t1
  vmv.x.s t3, v3
  addi  t4, t1, 1
  li    t5, ERR_ELEMENT
  blt   t1, t5, 4f
  li    t4, -1
4:
  li    a0, 8
  bne   t3, t4, fail
  addi  t1, t1, 1
  bne   t1, t2, 3b

  # ==========================================================================
  # Unit-stride load: retires at dispatch, so the error is a bus error
  # ==========================================================================
unit_stride:
  la    s9, unexpected
  vmv.v.i v4, -1
  li    t0, ERR_LINE
  mv    t5, s8
  vle32.v v4, (t0)
  fence
  li    a0, 9
  bne   s8, t5, fail
  li    a0, 10
  csrr  t3, CSR_BUSERR_CAUSE
  andi  t3, t3, 3
  li    t6, BUSERR_VLOAD
  bne   t3, t6, fail
  li    a0, 11
  csrr  t3, CSR_BUSERR_ADDR
  li    t6, ERR_LINE
  bne   t3, t6, fail
  csrw  CSR_BUSERR_CAUSE, zero

  # Failed elements are written as zero
  li    a0, 12
  vmv.v.i v5, 0
  vmsne.vv v6, v4, v5
  vcpop.m t3, v6
  bnez  t3, fail

  csrw  mtvec, s10
  li    a0, 0
  j     fail
unexpected:
  li    a0, 13
fail:
  mv    ra, s11
  ret

  .balign 4
record_trap:
  csrr  s4, mcause
  csrr  s5, mtval
  csrr  s6, mepc
  csrr  s7, vstart
  addi  s8, s8, 1
  jr    s9
