# ============================================================================
# review_fetch_stale.S : Code rewritten in shared memory after fence.i
# ============================================================================
# spike-harts: 0

#define CODE        0x10000800
#define LI_A0       0x00000513
#define ADDI_A0     0x00050513
#define RET         0x00008067
#define IMM(v)      ((v) << 20)

  .text
  .globl main
main:
  mv    s11, ra
  li    s0, CODE

  # Routine: a0 = 5, a0 += 7, return
  li    t0, LI_A0 | IMM(5)
  sw    t0, 0(s0)
  li    t0, ADDI_A0 | IMM(7)
  sw    t0, 4(s0)
  li    t0, RET
  sw    t0, 8(s0)
  fence.i
  jalr  ra, 0(s0)
  li    t1, 12
  li    s1, 1
  bne   a0, t1, fail

  # Run it again from the cache
  jalr  ra, 0(s0)
  li    s1, 2
  bne   a0, t1, fail

  # Rewrite one word in the middle of the cached line
  li    t0, ADDI_A0 | IMM(100)
  sw    t0, 4(s0)
  fence.i
  jalr  ra, 0(s0)
  li    t1, 105
  li    s1, 3
  bne   a0, t1, fail

  # Rewrite the first word, twice, with one fence.i after both
  li    t0, LI_A0 | IMM(1)
  sw    t0, 0(s0)
  li    t0, LI_A0 | IMM(20)
  sw    t0, 0(s0)
  fence.i
  jalr  ra, 0(s0)
  li    t1, 120
  li    s1, 4
  bne   a0, t1, fail

  # Move the return up over the add, in a loop of rewrites
  li    s2, 0
  li    s3, 8
1:
  addi  t0, s2, 30
  slli  t0, t0, 20
  ori   t0, t0, LI_A0
  sw    t0, 0(s0)
  li    t0, RET
  sw    t0, 4(s0)
  fence.i
  jalr  ra, 0(s0)
  addi  t1, s2, 30
  li    s1, 5
  bne   a0, t1, fail
  li    t0, ADDI_A0 | IMM(7)
  sw    t0, 4(s0)
  fence.i
  jalr  ra, 0(s0)
  addi  t1, s2, 37
  li    s1, 6
  bne   a0, t1, fail
  addi  s2, s2, 1
  bne   s2, s3, 1b

  li    s1, 0
fail:
  mv    a0, s1
  mv    ra, s11
  ret
