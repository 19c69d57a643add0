# ============================================================================
# isa_muldiv.S : Multiplier and divider with corner operands
# ============================================================================
# spike-harts: 0

  .text
  .globl main
main:
  la    s0, operands
  li    s1, 0
  li    s2, 12
outer:
  slli  t0, s1, 3
  add   t0, s0, t0
  ld    a1, 0(t0)
  li    s3, 0
inner:
  slli  t1, s3, 3
  add   t1, s0, t1
  ld    a2, 0(t1)
  mul    t2, a1, a2
  mulh   t3, a1, a2
  mulhsu t4, a1, a2
  mulhu  t5, a1, a2
  mulw   t6, a1, a2
  div    a3, a1, a2
  divu   a4, a1, a2
  rem    a5, a1, a2
  remu   a6, a1, a2
  divw   a7, a1, a2
  divuw  s4, a1, a2
  remw   s5, a1, a2
  remuw  s6, a1, a2
  # Back-to-back dependent use of each result
  add   s7, t2, t3
  add   s7, s7, a3
  xor   s8, a5, a7
  addi  s3, s3, 1
  blt   s3, s2, inner
  addi  s1, s1, 1
  blt   s1, s2, outer
  li    a0, 0
  ret

  .section .rodata
  .align 3
operands:
  .dword 0
  .dword 1
  .dword -1
  .dword 2
  .dword -2
  .dword 0x8000000000000000
  .dword 0x7fffffffffffffff
  .dword 0x0000000080000000
  .dword 0xffffffff80000000
  .dword 0x00000000ffffffff
  .dword 0x123456789abcdef1
  .dword 7
