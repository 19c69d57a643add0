# ============================================================================
# top_vec_order_tiles.S : Vector and scalar loads of a word another tile writes
# ============================================================================
# march: zve64x

#include "vec_test.h"

#define WORD        0x10007000
#define DONE        0x10007040
#define READY       0x10007080
#define MAGIC       0x5eadface0badcafe
#define SLOW_BASE   0x80080000
#define ROUNDS      64

  .text
  .globl main
main:
  bnez  a0, writer

  # Hart 0: the vector load is older than the scalar load, so the scalar
  # load never returns an older value of the counter
  li    s0, WORD
  li    t0, DONE
  sd    zero, 0(t0)
  sd    zero, 0(s0)
  li    t0, READY
  li    t1, MAGIC
  sd    t1, 0(t0)
  li    s1, ROUNDS
  li    a2, SLOW_BASE
  li    t2, 128
1:
  li    t0, 32
  vsetvli t1, t0, e32, m4, tu, mu
  vlse32.v v24, (a2), t2
  li    t0, 1
  vsetvli t1, t0, e32, m1, tu, mu
  vle32.v v5, (s0)
  lw    t4, 0(s0)
  vmv.x.s t3, v5
  li    a0, 1
  bltu  t4, t3, done

  # A scalar load, then a vector load, in the other order
  lw    t4, 0(s0)
  vle32.v v6, (s0)
  vmv.x.s t3, v6
  li    a0, 2
  bltu  t3, t4, done
  addi  s1, s1, -1
  bnez  s1, 1b
  li    a0, 0
done:
  li    t0, DONE
  li    t1, 1
  sd    t1, 0(t0)
  ret

  # Hart 1 counts up in the word from the time hart 0 has cleared it until
  # hart 0 is done. Shared memory is not cleared at reset, hence the start
  # word.
writer:
  li    s0, WORD
  li    s1, DONE
  li    t0, READY
  li    t1, MAGIC
3:
  ld    t2, 0(t0)
  bne   t2, t1, 3b
  li    t0, 1
2:
  sw    t0, 0(s0)
  addi  t0, t0, 1
  ld    t1, 0(s1)
  beqz  t1, 2b
  li    a0, 0
  ret
