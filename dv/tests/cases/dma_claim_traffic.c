/* ============================================================================
 * dma_claim_traffic.c : DRAM streams beside a store behind a DMA claim
 * ============================================================================ */

#include "jv_test.h"

#define CTRL(h)         ((volatile uint64_t *)(JV_HOST_ARGS + 0x400 + 64 * (h)))
#define C_MODE          0
#define C_STOP          1
#define C_PROGRESS      2
#define C_PARAM         3
#define C_SUM           4
#define C_MAX           5
#define C_COUNT         6
#define C_GO            7

#define MODE_STREAM     1
#define MODE_WAIT       2

#define DRAM_SCRATCH(h) ((volatile uint64_t *)(0x80400000ul + 0x1000 * (h)))

static inline uint64_t cycles(void)
{
  uint64_t value;
  asm volatile("csrr %0, mcycle" : "=r"(value)::"memory");
  return value;
}

/* Posted stores and blocking loads of the hart's own lines. Each load reads
 * a line stored 16 rounds before and is timed from issue to its data. */
static void stream(uint64_t hart, volatile uint64_t *c)
{
  volatile uint64_t *words = DRAM_SCRATCH(hart);
  uint64_t sum = 0;
  uint64_t most = 0;
  for (uint64_t i = 0;; i++) {
    words[8 * (i % 32)] = i;
    uint64_t start = cycles();
    uint64_t seen = words[8 * ((i + 16) % 32)];
    uint64_t spent = cycles() - start;
    JV_CHECK(i < 16 || seen == i - 16, 2);
    sum += spent;
    if (spent > most) {
      most = spent;
    }
    c[C_SUM] = sum;
    c[C_MAX] = most;
    c[C_COUNT] = i + 1;
    c[C_PROGRESS] = i + 1;
    if ((i & 7) == 7 && c[C_STOP]) {
      return;
    }
  }
}

/* One store to a line that a DMA transfer claims, timed to its acknowledge */
static void wait_on_claim(volatile uint64_t *c)
{
  volatile uint64_t *line = (volatile uint64_t *)(JV_DRAM_BASE + c[C_PARAM]);
  while (c[C_GO] == 0) {
  }
  c[C_PROGRESS] = 1;
  uint64_t start = cycles();
  *line = 0x5a5a5a5a5a5a5a5aul;
  asm volatile("fence" ::: "memory");
  c[C_SUM] = cycles() - start;
  c[C_PROGRESS] = 2;
  while (c[C_STOP] == 0) {
  }
}

int main(uint64_t hart)
{
  volatile uint64_t *c = CTRL(hart);

  switch (c[C_MODE]) {
    case MODE_STREAM: stream(hart, c); break;
    case MODE_WAIT:   wait_on_claim(c); break;
    default:          break;
  }
  return 0;
}
