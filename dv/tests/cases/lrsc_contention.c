/* ============================================================================
 * lrsc_contention.c : LR/SC and AMO increments on one shared word
 * ============================================================================
 * Every started hart adds ROUNDS through LR/SC to the first doubleword of a
 * shared word and ROUNDS through amoadd to the second. Self-checking: both
 * totals must equal the number of increments. The finish count sits in
 * another word and is polled with loads, because an AMO poll in the LR/SC
 * word would clear the other harts' reservations on every pass. */

#include "jv_test.h"

#define ROUNDS 24
#define WORD_OFFSET 0x3C0 /* bank 15 after reset */
#define DONE_OFFSET 0x400 /* bank 0 after reset */

static volatile uint64_t start_flag __attribute__((section(".data"))) = 0;

int main(uint64_t hart)
{
  volatile uint64_t *lrsc = JV_SMEM(uint64_t, WORD_OFFSET);
  volatile uint64_t *amo = JV_SMEM(uint64_t, WORD_OFFSET + 8);
  volatile uint64_t *done = JV_SMEM(uint64_t, DONE_OFFSET);
  uint64_t tiles = JV_ARGS->tiles;
  uint64_t mask = JV_ARGS->mask;
  uint64_t first = 0;
  uint64_t old, value, fail;

  JV_CHECK(tiles >= 1 && tiles <= 16 && mask != 0, 1);
  while (((mask >> first) & 1) == 0) {
    first++;
  }

  /* The lowest started hart clears the word and releases the others */
  if (hart == first) {
    *lrsc = 0;
    *amo = 0;
    *done = 0;
    asm volatile("fence" ::: "memory");
    start_flag = 1;
    asm volatile("fence" ::: "memory");
  } else {
    while (start_flag == 0) {
    }
  }

  for (int i = 0; i < ROUNDS; i++) {
    do {
      asm volatile("lr.d %0, (%1)" : "=r"(value) : "r"(lrsc) : "memory");
      asm volatile("sc.d %0, %2, (%1)" : "=r"(fail) : "r"(lrsc), "r"(value + 1) : "memory");
    } while (fail != 0);
    asm volatile("amoadd.d %0, %2, (%1)" : "=r"(old) : "r"(amo), "r"(1ul) : "memory");
  }

  asm volatile("amoadd.d %0, %2, (%1)" : "=r"(old) : "r"(done), "r"(1ul) : "memory");
  while (*done != tiles) {
  }

  JV_CHECK(*lrsc == tiles * ROUNDS, 2);
  JV_CHECK(*amo == tiles * ROUNDS, 3);
  return 0;
}
