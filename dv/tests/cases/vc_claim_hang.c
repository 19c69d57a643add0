/* ============================================================================
 * vc_claim_hang.c : Stores to a claimed line beside 64-byte DRAM writes
 * ============================================================================
 * march: zve64x */

#include "jv_test.h"

#define CTRL(h)         ((volatile uint64_t *)(JV_HOST_ARGS + 0x400 + 64 * (h)))
#define C_MODE          0
#define C_STOP          1
#define C_PROGRESS      2
#define C_PARAM         3
#define C_COUNT         5

#define MODE_CLAIM      1
#define MODE_WRITER     2

#define SYNC_BASE       0x03000000ul
#define MBOX(m)         ((volatile uint64_t *)(SYNC_BASE + 0x2000 + 0x40 * (m)))

#define WARM_WRITES     16
#define WRITE_MARK      0xa0ul

/* Posted stores to one doubleword of the claimed line, then a read back */
static void claim_stores(uint64_t hart, volatile uint64_t *c)
{
  volatile uint64_t *word = (volatile uint64_t *)(JV_DRAM_BASE + c[C_PARAM]) + (hart & 1);
  uint64_t count = c[C_COUNT];

  c[C_PROGRESS] = 1;
  (void)*MBOX(0);
  for (uint64_t i = 1; i <= count; i++) {
    *word = (hart << 56) | i;
  }
  asm volatile("fence" ::: "memory");
  JV_CHECK(*word == ((hart << 56) | count), 2);
  c[C_PROGRESS] = 2;
  while (c[C_STOP] == 0) {
  }
}

/* One 64-byte write per step, doubleword k of step i holding mark, i and k */
static void write_step(uint64_t base, uint64_t i)
{
  uint64_t addr = base + 64 * i;
  uint64_t fill = (WRITE_MARK << 56) | (i << 8);
  asm volatile("vsetivli zero, 8, e64, m2, ta, ma\n\t"
               "vid.v v4\n\t"
               "vor.vx v4, v4, %1\n\t"
               "vse64.v v4, (%0)"
               :
               : "r"(addr), "r"(fill)
               : "v4", "v5", "memory");
}

/* A short pass brings the loop into the instruction cache, so the long pass
 * after the second start word fetches nothing */
static void dram_writes(volatile uint64_t *c)
{
  uint64_t base = JV_DRAM_BASE + c[C_PARAM];
  uint64_t count = c[C_COUNT];

  for (uint64_t pass = 0; pass < 2; pass++) {
    uint64_t steps = pass ? count : WARM_WRITES;
    c[C_PROGRESS] = 1 + 2 * pass;
    (void)*MBOX(0);
    for (uint64_t i = 0; i < steps; i++) {
      write_step(base, i);
    }
    asm volatile("fence" ::: "memory");
    c[C_PROGRESS] = 2 + 2 * pass;
  }
  while (c[C_STOP] == 0) {
  }
}

int main(uint64_t hart)
{
  volatile uint64_t *c = CTRL(hart);

  switch (c[C_MODE]) {
    case MODE_CLAIM:  claim_stores(hart, c); break;
    case MODE_WRITER: dram_writes(c); break;
    default:          break;
  }
  return 0;
}
