# ============================================================================
# isa_branch.S : Branches, jumps and mispredicted patterns
# ============================================================================
# spike-harts: 0

  .text
  .globl main
main:
  mv    s11, ra
  li    s0, 0
  li    s1, 64
  li    s2, 0
  li    a1, -5
  li    a2, 3

  # Every compare type, taken and not taken in alternation
loop:
  andi  t0, s0, 1
  beqz  t0, even
  addi  s2, s2, 1
even:
  andi  t1, s0, 3
  bnez  t1, 1f
  addi  s2, s2, 2
1:
  blt   a1, a2, 2f
  addi  s2, s2, 100
2:
  bge   a1, a2, 3f
  addi  s2, s2, 3
3:
  bltu  a1, a2, 4f
  addi  s2, s2, 4
4:
  bgeu  a1, a2, 5f
  addi  s2, s2, 200
5:
  # Data-dependent direction the BHT cannot learn at once
  srli  t2, s0, 2
  xor   t2, t2, s0
  andi  t2, t2, 1
  beq   t2, zero, 6f
  addi  s2, s2, 5
6:
  addi  a1, a1, 1
  addi  s0, s0, 1
  bne   s0, s1, loop

  # Calls, indirect jumps and a jump table
  call  leaf
  la    t3, table
  li    s3, 0
7:
  slli  t4, s3, 3
  add   t4, t3, t4
  ld    t5, 0(t4)
  jalr  ra, 0(t5)
  addi  s3, s3, 1
  li    t6, 3
  blt   s3, t6, 7b
  jal   x0, 8f
  addi  s2, s2, 999
8:
  mv    ra, s11
  li    a0, 0
  ret

leaf:
  addi  s2, s2, 7
  ret
target0:
  addi  s2, s2, 11
  ret
target1:
  addi  s2, s2, 13
  jalr  x0, 0(ra)
target2:
  addi  s2, s2, 17
  ret

  .section .rodata
  .align 3
table:
  .dword target0
  .dword target1
  .dword target2
