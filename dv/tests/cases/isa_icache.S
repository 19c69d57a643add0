# ============================================================================
# isa_icache.S : Instruction-cache hits, misses, replacement and fence.i
# ============================================================================
# spike-harts: 0
# way_1, way_2 and way_3 sit 8 KiB apart in set 100, so at most two of them
# fit. The testbench counts the refills of their lines and expects the
# numbers given for each step below under LRU replacement (pseudo-LRU over
# two ways is exact LRU).

#define SMEM_CODE  0x10000800
#define DRAM_CODE  0x80080000

  .text
  .globl main
main:
  addi  sp, sp, -16
  sd    ra, 0(sp)
  li    s1, 0

  # The testbench knows these addresses
  la    t0, way_1
  li    t1, 0x80003900
  bne   t0, t1, placement
  la    t0, way_2
  li    t1, 0x80005900
  bne   t0, t1, placement
  la    t0, way_3
  li    t1, 0x80007900
  bne   t0, t1, placement

  # Two misses, then hits only: refills 1, 1, 0
  call  way_1
  call  way_2
  li    s2, 8
1:
  call  way_1
  call  way_2
  addi  s2, s2, -1
  bnez  s2, 1b

  # way_3 replaces way_1, which then replaces way_3: refills 2, 1, 1
  call  way_3
  call  way_2
  call  way_1

  # Three lines cycling through two ways: refills 4, 3, 4
  li    s2, 3
2:
  call  way_1
  call  way_2
  call  way_3
  addi  s2, s2, -1
  bnez  s2, 2b

  # Code written to the shared window and to DRAM, run, rewritten, run again
  li    a0, SMEM_CODE
  li    a1, 11
  call  write_code
  li    a0, DRAM_CODE
  li    a1, 22
  call  write_code
  fence.i
  li    t0, SMEM_CODE
  jalr  t0
  add   s1, s1, a0
  li    t0, DRAM_CODE
  jalr  t0
  add   s1, s1, a0

  li    a0, SMEM_CODE
  li    a1, 33
  call  write_code
  li    a0, DRAM_CODE
  li    a1, 44
  call  write_code
  fence.i
  li    t0, SMEM_CODE
  jalr  t0
  add   s1, s1, a0
  li    t0, DRAM_CODE
  jalr  t0
  add   s1, s1, a0

  # fence.i also drops way_2: refills 4, 4, 4
  call  way_2

  # 13 calls of way_1, 14 of way_2, 4 of way_3, and the four constants
  li    t0, 13 * 1 + 14 * 2 + 4 * 3 + 11 + 22 + 33 + 44
  sub   a0, s1, t0
  ld    ra, 0(sp)
  addi  sp, sp, 16
  ret

placement:
  li    a0, 1
  ld    ra, 0(sp)
  addi  sp, sp, 16
  ret

# Writes "li a0, <a1>; ret" followed by nops over one 64-byte line at a0
write_code:
  slli  t0, a1, 20
  li    t1, 0x00000513
  or    t0, t0, t1
  sw    t0, 0(a0)
  li    t1, 0x00008067
  sw    t1, 4(a0)
  li    t1, 0x00000013
  li    t2, 14
  addi  t3, a0, 8
3:
  sw    t1, 0(t3)
  addi  t3, t3, 4
  addi  t2, t2, -1
  bnez  t2, 3b
  ret

# ============================================================================
# Three lines in one set
# ============================================================================
  .section .text.ways, "ax"
  .balign 0x2000
  .skip 0x1900
way_1:
  addi  s1, s1, 1
  ret
  .balign 64

  .balign 0x2000
  .skip 0x1900
way_2:
  addi  s1, s1, 2
  ret
  .balign 64

  .balign 0x2000
  .skip 0x1900
way_3:
  addi  s1, s1, 3
  ret
  .balign 64
