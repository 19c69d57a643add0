/* ============================================================================
 * tile_reset.c : One tile looping while the others check shared memory
 * ============================================================================ */

#include "jv_test.h"

#define VICTIM      1
#define WORDS       ((volatile uint64_t *)(JV_HOST_ARGS + 0x100))
#define W_ENTRIES   0
#define W_TCM_KEPT  1
#define W_COUNT     2
#define TCM_MARK    JV_TCM(uint64_t, 0x7000)
#define MAGIC       0x5a17c0de0badf00dul
#define ROUNDS      300

int main(uint64_t hart)
{
  volatile uint64_t *slot = JV_SMEM(uint64_t, 0x1000 + 64 * hart);

  if (hart == VICTIM) {
    /* The flag lands before the entry count, which the testbench polls */
    WORDS[W_TCM_KEPT] = *TCM_MARK == MAGIC;
    asm volatile("fence" ::: "memory");
    WORDS[W_ENTRIES] = WORDS[W_ENTRIES] + 1;
    *TCM_MARK = MAGIC;
    asm volatile("fence" ::: "memory");
    for (uint64_t i = 0;; i++) {
      slot[i % 8] = i;
      JV_CHECK(slot[i % 8] == i, 2);
      WORDS[W_COUNT] = i + 1;
    }
  }

  for (uint64_t i = 0; i < ROUNDS; i++) {
    uint64_t value = (hart << 32) ^ (i * 0x9e3779b97f4a7c15ul);
    slot[i % 8] = value;
    JV_CHECK(slot[i % 8] == value, 3);
  }
  return 0;
}
