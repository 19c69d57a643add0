/* ============================================================================
 * review_stale_sc_tiles.c : Stale SC with the lock taken by another tile
 * ============================================================================ */

#include "jv_test.h"

#define LOCK_OFFSET     0x000 /* bank 0 after reset */
#define SCRATCH_OFFSET  0x040 /* bank 1 */
#define LOCKER          0
#define OTHER           1

static volatile uint64_t step __attribute__((section(".data"))) = 0;

static inline uint64_t load_reserved(volatile uint64_t *addr)
{
  uint64_t value;
  asm volatile("lr.d %0, (%1)" : "=r"(value) : "r"(addr) : "memory");
  return value;
}

static inline uint64_t store_conditional(volatile uint64_t *addr, uint64_t value)
{
  uint64_t fail;
  asm volatile("sc.d %0, %2, (%1)" : "=r"(fail) : "r"(addr), "r"(value) : "memory");
  return fail;
}

static void wait_step(uint64_t value)
{
  while (step != value) {
  }
}

int main(uint64_t hart)
{
  volatile uint64_t *lock = JV_SMEM(uint64_t, LOCK_OFFSET);
  volatile uint64_t *scratch = JV_SMEM(uint64_t, SCRATCH_OFFSET);

  JV_CHECK(((JV_ARGS->mask >> LOCKER) & 1) && ((JV_ARGS->mask >> OTHER) & 1), 0x10);

  /* The other tile takes the lock when told */
  if (hart == OTHER) {
    wait_step(1);
    *lock = 1;
    asm volatile("fence" ::: "memory");
    step = 2;
    return 0;
  }
  if (hart != LOCKER) {
    return 0;
  }

  *lock = 0;
  *scratch = 0;
  asm volatile("fence" ::: "memory");

  /* First attempt, abandoned with an SC to the scratch word */
  JV_CHECK(load_reserved(lock) == 0, 1);
  JV_CHECK(store_conditional(scratch, 2) == 1, 2);

  step = 1;
  wait_step(2);

  /* Second attempt sees the lock held and is abandoned the same way */
  JV_CHECK(load_reserved(lock) == 1, 3);
  JV_CHECK(store_conditional(scratch, 2) == 1, 4);

  /* The cancelling SC took the reservation, so this SC must fail */
  JV_CHECK(store_conditional(lock, 2) == 1, 5);
  JV_CHECK(*lock == 1, 6);
  JV_CHECK(*scratch == 0, 7);

  /* A pair with nothing between succeeds */
  JV_CHECK(load_reserved(lock) == 1, 8);
  JV_CHECK(store_conditional(lock, 2) == 0, 9);
  JV_CHECK(*lock == 2, 10);
  return 0;
}
