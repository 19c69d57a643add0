# ============================================================================
# isa_csr.S : CSR access forms on the machine CSRs
# ============================================================================
# spike-harts: 0

  .text
  .globl main
main:
  csrr  t0, mhartid
  csrr  t1, misa
  csrr  t2, mstatus
  li    a1, 0x5a5a5a5a5a5a5a5a
  csrrw t3, mscratch, a1
  csrrs t4, mscratch, zero
  li    a2, 0xff
  csrrc t5, mscratch, a2
  csrrs t6, mscratch, a2
  csrrwi a3, mscratch, 17
  csrrsi a4, mscratch, 8
  csrrci a5, mscratch, 1
  csrr  a6, mscratch
  # Trap CSRs are read and write
  li    a1, 0x80000444
  csrw  mepc, a1
  csrr  a7, mepc
  li    a1, 0x13
  csrw  mcause, a1
  csrr  s0, mcause
  li    a1, 0x1234
  csrw  mtval, a1
  csrr  s1, mtval
  # Interrupt enables: timer, software, external. Spike has no bus-error
  # interrupt (bit 16), so isa_interrupts checks that bit instead.
  li    a1, 0x888
  csrw  mie, a1
  csrr  s2, mie
  csrw  mie, zero
  # mstatus MPP and MPIE
  li    a1, 0x1880
  csrs  mstatus, a1
  csrr  s3, mstatus
  li    a1, 0x1800
  csrc  mstatus, a1
  csrr  s4, mstatus
  csrr  s5, mcounteren
  # mtvec keeps its value
  csrr  s6, mtvec
  csrw  mtvec, s6
  csrr  s7, mtvec
  li    a0, 0
  ret
