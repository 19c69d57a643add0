/* ============================================================================
 * window_fault.c : Accesses outside every region fault precisely
 * ============================================================================
 * spike-harts: 0
 *
 * Only addresses that Spike's memory map also leaves unmapped are used, so
 * the causes and mtval are compared with Spike. */

#include "jv_test.h"

static volatile uint64_t causes[32];
static volatile uint64_t tvals[32];
static volatile uint64_t traps;

uint64_t jv_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  causes[traps] = cause;
  tvals[traps] = tval;
  traps++;
  if (cause == CAUSE_FETCH_ACCESS) {
    return regs[1];
  }
  return epc + 4;
}

static const uint64_t bad[] = {
  0x00000100ul,  /* below the TCM */
  0x00020000ul,  /* just past the TCM */
  0x0001fff8ul + 0x10ul,
  0x03000000ul,  /* synchronization unit, answers an error */
  0x10200000ul,  /* just past the 16-bank shared window */
  0x40000000ul,
  0x100000000ul, /* bit 32 set */
  0x8000000080000000ul,
};

int main(uint64_t hart)
{
  uint64_t n = sizeof(bad) / sizeof(bad[0]);
  uint64_t expected = 0;
  uint64_t value;

  for (uint64_t i = 0; i < n; i++) {
    volatile uint64_t *p = (volatile uint64_t *)bad[i];
    value = 0;
    asm volatile("ld %0, 0(%1)" : "+r"(value) : "r"(p) : "memory");
    JV_CHECK(value == 0, 1);
    expected++;
    JV_CHECK(traps == expected && causes[expected - 1] == CAUSE_LOAD_ACCESS, 2);
    JV_CHECK(tvals[expected - 1] == bad[i], 3);

    asm volatile("sd %0, 0(%1)" ::"r"(i), "r"(p) : "memory");
    expected++;
    JV_CHECK(traps == expected && causes[expected - 1] == CAUSE_STORE_ACCESS, 4);
    JV_CHECK(tvals[expected - 1] == bad[i], 5);
  }

  /* Fetch outside every region */
  asm volatile("jalr ra, 0(%0)" ::"r"(0x40000000ul) : "ra", "memory");
  expected++;
  JV_CHECK(traps == expected && causes[expected - 1] == CAUSE_FETCH_ACCESS, 6);
  JV_CHECK(tvals[expected - 1] == 0x40000000ul, 7);
  return 0;
}
