# ============================================================================
# isa_alu.S : RV64I integer register and immediate instructions
# ============================================================================
# spike-harts: 0

  .text
  .globl main
main:
  li    s0, 0x123456789abcdef0
  li    s1, -7
  li    s2, 13
  li    s3, 0x8000000000000000
  li    s4, 0x7fffffff

  # Register-register
  add   t0, s0, s1
  sub   t1, s0, s2
  sll   t2, s0, s2
  slt   t3, s1, s2
  sltu  t4, s1, s2
  xor   t5, s0, s1
  srl   t6, s3, s2
  sra   a1, s3, s2
  or    a2, s0, s2
  and   a3, s0, s1

  # Register-immediate
  addi  t0, s0, -2048
  slti  t1, s1, -6
  sltiu t2, s2, 2047
  xori  t3, s0, -1
  ori   t4, s1, 0x555
  andi  t5, s0, 0x7f0
  slli  t6, s0, 63
  srli  a1, s3, 1
  srai  a2, s3, 63

  # Word forms
  addw  t0, s4, s4
  subw  t1, s1, s4
  sllw  t2, s4, s2
  srlw  t3, s1, s2
  sraw  t4, s1, s2
  addiw t5, s4, 1
  slliw t6, s4, 31
  srliw a1, s1, 31
  sraiw a2, s1, 3

  # Upper immediates
  lui   t0, 0xfffff
  lui   t1, 0x7ffff
  auipc t2, 0
  auipc t3, 0x80000

  # x0 never changes
  addi  x0, x0, 5
  add   t4, x0, x0

  # Self check on one value
  li    t0, 0x0123456789abcdef
  li    t1, 0x00ff00ff00ff00ff
  and   t2, t0, t1
  li    t3, 0x0023006700ab00ef
  bne   t2, t3, 1f
  li    a0, 0
  ret
1:
  li    a0, 3
  ret
