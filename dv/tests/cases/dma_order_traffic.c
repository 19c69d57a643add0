/* ============================================================================
 * dma_order_traffic.c : Random DRAM loads and stores on shared lines
 * ============================================================================ */

#include "jv_test.h"

#define CTRL(h)      ((volatile uint64_t *)(JV_HOST_ARGS + 0x400 + 64 * (h)))
#define C_MODE       0
#define C_STOP       1
#define C_PROGRESS   2
#define C_PARAM      3
#define C_COUNT      5

#define LINES        64
#define AREA         ((volatile uint64_t *)0x80600000ul)

/* Every stored value is unique to its hart and round, so the model can tell
 * each write apart. Loads are checked by the model alone. */
int main(uint64_t hart)
{
  volatile uint64_t *c = CTRL(hart);
  uint64_t state = (c[C_PARAM] << 8) ^ (hart * 0x9e3779b97f4a7c15ul) ^ 1;
  uint64_t lines = c[C_COUNT] ? c[C_COUNT] : LINES;
  uint64_t sink = 0;

  if (c[C_MODE] == 0) {
    return 0;
  }
  for (uint64_t i = 0;; i++) {
    state = state * 6364136223846793005ul + 1442695040888963407ul;
    uint64_t pick = state >> 33;
    volatile uint64_t *word = AREA + 8 * (pick % lines) + ((pick >> 8) & 7);
    if ((pick >> 12) & 1) {
      *word = (hart << 56) | (i << 8) | 0xA5;
    } else {
      sink += *word;
    }
    c[C_PROGRESS] = i + 1;
    if ((i & 7) == 7 && c[C_STOP]) {
      break;
    }
  }
  c[4] = sink;
  return 0;
}
