# ============================================================================
# review_stale_sc.S : Stale SC after a cancelling SC
# ============================================================================
# spike-harts: 0

#define LOCK     0x10000000
#define SCRATCH  0x10000040

  .text
  .globl main
main:
  li    s0, LOCK
  li    s1, SCRATCH
  li    s2, 1
  li    s3, 2
  sd    zero, 0(s0)
  sd    zero, 0(s1)
  fence

  # First acquire attempt, abandoned with an SC to the scratch word
  lr.d  t0, (s0)
  li    a0, 1
  bnez  t0, fail
  sc.d  t1, s3, (s1)
  li    a0, 2
  bne   t1, s2, fail

  # Another thread takes the lock
  sd    s2, 0(s0)
  fence

  # Second attempt sees the lock held and is abandoned the same way
  lr.d  t0, (s0)
  li    a0, 3
  bne   t0, s2, fail
  sc.d  t1, s3, (s1)
  li    a0, 4
  bne   t1, s2, fail

  # The cancelling SC took the reservation, so this SC must fail
  sc.d  t2, s3, (s0)
  li    a0, 5
  bne   t2, s2, fail
  ld    t3, 0(s0)
  li    a0, 6
  bne   t3, s2, fail
  ld    t4, 0(s1)
  li    a0, 7
  bnez  t4, fail

  # No SC between LR and SC: the pair succeeds
  lr.d  t0, (s0)
  sc.d  t2, s3, (s0)
  li    a0, 8
  bnez  t2, fail
  ld    t3, 0(s0)
  li    a0, 9
  bne   t3, s3, fail

  li    a0, 0
fail:
  ret
