# ============================================================================
# crt0.S : Test program start-up, trap entry and exit
# ============================================================================

#include "jv_test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  # Clear every register so that the trace does not depend on reset values
  li    x1, 0
  li    x2, 0
  li    x3, 0
  li    x4, 0
  li    x5, 0
  li    x6, 0
  li    x7, 0
  li    x8, 0
  li    x9, 0
  li    x10, 0
  li    x11, 0
  li    x12, 0
  li    x13, 0
  li    x14, 0
  li    x15, 0
  li    x16, 0
  li    x17, 0
  li    x18, 0
  li    x19, 0
  li    x20, 0
  li    x21, 0
  li    x22, 0
  li    x23, 0
  li    x24, 0
  li    x25, 0
  li    x26, 0
  li    x27, 0
  li    x28, 0
  li    x29, 0
  li    x30, 0
  li    x31, 0

  # Trap vector and stacks, both in the tile's own TCM
  la    t0, trap_entry
  csrw  mtvec, t0
  li    t0, JV_TRAP_STACK_TOP
  csrw  mscratch, t0
  li    sp, JV_STACK_TOP
  .option push
  .option norelax
  la    gp, __global_pointer$
  .option pop

#ifdef __riscv_vector
  # Vector state starts dirty, so the unit is usable and mstatus.VS never
  # changes later. The register file is cleared because Spike starts at zero.
  li    t0, 0x600
  csrs  mstatus, t0
  vsetvli t0, zero, e8, m8, ta, ma
  vmv.v.i v0, 0
  vmv.v.i v8, 0
  vmv.v.i v16, 0
  vmv.v.i v24, 0
  li    t0, 0
#endif

  csrr  a0, mhartid
  call  main

  # Exit code 0 reports pass, anything else a failure code
  .globl jv_exit
jv_exit:
  beqz  a0, 1f
  slli  a0, a0, 1
  ori   a0, a0, 1
  j     2f
1:
  li    a0, 1
2:
  csrr  t0, mhartid
  slli  t0, t0, 3
  li    t1, JV_TOHOST_BASE
  add   t1, t1, t0
  fence
  sd    a0, 0(t1)
  fence
3:
  j     3b

# ============================================================================
# Trap entry
# ============================================================================
# Every register is saved on the trap stack and handed to jv_trap(), which
# returns the PC to resume at. The default handler ends the test.
  .align 6
  .globl trap_entry
trap_entry:
  csrrw sp, mscratch, sp
  addi  sp, sp, -256
  sd    x1, 8(sp)
  sd    x3, 24(sp)
  sd    x4, 32(sp)
  sd    x5, 40(sp)
  sd    x6, 48(sp)
  sd    x7, 56(sp)
  sd    x8, 64(sp)
  sd    x9, 72(sp)
  sd    x10, 80(sp)
  sd    x11, 88(sp)
  sd    x12, 96(sp)
  sd    x13, 104(sp)
  sd    x14, 112(sp)
  sd    x15, 120(sp)
  sd    x16, 128(sp)
  sd    x17, 136(sp)
  sd    x18, 144(sp)
  sd    x19, 152(sp)
  sd    x20, 160(sp)
  sd    x21, 168(sp)
  sd    x22, 176(sp)
  sd    x23, 184(sp)
  sd    x24, 192(sp)
  sd    x25, 200(sp)
  sd    x26, 208(sp)
  sd    x27, 216(sp)
  sd    x28, 224(sp)
  sd    x29, 232(sp)
  sd    x30, 240(sp)
  sd    x31, 248(sp)
  csrr  t0, mscratch
  sd    t0, 16(sp)

  csrr  a0, mcause
  csrr  a1, mepc
  csrr  a2, mtval
  mv    a3, sp
  call  jv_trap
  csrw  mepc, a0

  # The trap stack pointer goes back to mscratch, the old sp to sp
  addi  t0, sp, 256
  csrw  mscratch, t0
  ld    x1, 8(sp)
  ld    x3, 24(sp)
  ld    x4, 32(sp)
  ld    x5, 40(sp)
  ld    x6, 48(sp)
  ld    x7, 56(sp)
  ld    x8, 64(sp)
  ld    x9, 72(sp)
  ld    x10, 80(sp)
  ld    x11, 88(sp)
  ld    x12, 96(sp)
  ld    x13, 104(sp)
  ld    x14, 112(sp)
  ld    x15, 120(sp)
  ld    x16, 128(sp)
  ld    x17, 136(sp)
  ld    x18, 144(sp)
  ld    x19, 152(sp)
  ld    x20, 160(sp)
  ld    x21, 168(sp)
  ld    x22, 176(sp)
  ld    x23, 184(sp)
  ld    x24, 192(sp)
  ld    x25, 200(sp)
  ld    x26, 208(sp)
  ld    x27, 216(sp)
  ld    x28, 224(sp)
  ld    x29, 232(sp)
  ld    x30, 240(sp)
  ld    x31, 248(sp)
  ld    sp, 16(sp)
  mret

# ============================================================================
# Default trap handler
# ============================================================================
# An unexpected trap fails the test with code 0x100 + mcause[7:0], interrupts
# with 0x200 + the interrupt number.
  .weak jv_trap
jv_trap:
  bltz  a0, 1f
  andi  a0, a0, 0xff
  addi  a0, a0, 0x100
  j     jv_exit
1:
  andi  a0, a0, 0xff
  addi  a0, a0, 0x200
  j     jv_exit
