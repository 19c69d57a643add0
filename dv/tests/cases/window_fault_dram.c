/* ============================================================================
 * window_fault_dram.c : Accesses past a 256 MiB DRAM window fault
 * ============================================================================
 * Run with +dram_log2=28, so the partition's DRAM window is 0x8000_0000 to
 * 0x8FFF_FFFF, which still holds the host words. Self-checking, since Spike
 * maps all of DRAM.
 * march: zve64x */

#include "jv_test.h"

#define WINDOW_END 0x90000000ul

static volatile uint64_t last_cause;
static volatile uint64_t last_tval;
static volatile uint64_t last_vstart;
static volatile uint64_t traps;

uint64_t jv_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  uint64_t vstart;
  asm volatile("csrr %0, vstart" : "=r"(vstart));
  asm volatile("csrw vstart, zero");
  last_cause = cause;
  last_tval = tval;
  last_vstart = vstart;
  traps++;
  return epc + 4;
}

#define EXPECT(n, cause, tval, code)                                                     \
  JV_CHECK(traps == (n) && last_cause == (cause) && last_tval == (uint64_t)(tval), code)

int main(uint64_t hart)
{
  volatile uint64_t *last = (volatile uint64_t *)(WINDOW_END - 8);
  volatile uint64_t *past = (volatile uint64_t *)WINDOW_END;
  volatile uint64_t *far = (volatile uint64_t *)0xfffffff8ul;
  uint64_t value = 0;

  /* Last word of the window */
  *last = 0x1234;
  JV_CHECK(*last == 0x1234, 1);
  JV_CHECK(traps == 0, 2);

  /* First word past it, and the top of the DRAM region */
  asm volatile("ld %0, 0(%1)" : "+r"(value) : "r"(past) : "memory");
  EXPECT(1, CAUSE_LOAD_ACCESS, past, 3);
  asm volatile("sd %0, 0(%1)" ::"r"(value), "r"(past) : "memory");
  EXPECT(2, CAUSE_STORE_ACCESS, past, 4);
  asm volatile("lw %0, 0(%1)" : "+r"(value) : "r"(far) : "memory");
  EXPECT(3, CAUSE_LOAD_ACCESS, far, 5);
  asm volatile("sb %0, 0(%1)" ::"r"(value), "r"(far) : "memory");
  EXPECT(4, CAUSE_STORE_ACCESS, far, 6);
  JV_CHECK(value == 0, 7);

  /* Vector accesses that cross the end of the window fault at the element
     past it, with vstart at that element */
  uint64_t vl;
  uint64_t stride = 8;
  uint64_t base = WINDOW_END - 16;
  asm volatile("vsetivli %0, 4, e64, m1, ta, ma" : "=r"(vl));
  asm volatile("vle64.v v1, (%0)" ::"r"(base) : "memory");
  EXPECT(5, CAUSE_LOAD_ACCESS, WINDOW_END, 8);
  JV_CHECK(last_vstart == 2, 9);
  asm volatile("vlse64.v v2, (%0), %1" ::"r"(base), "r"(stride) : "memory");
  EXPECT(6, CAUSE_LOAD_ACCESS, WINDOW_END, 10);
  JV_CHECK(last_vstart == 2, 11);
  asm volatile("vse64.v v1, (%0)" ::"r"(base) : "memory");
  EXPECT(7, CAUSE_STORE_ACCESS, WINDOW_END, 12);
  JV_CHECK(last_vstart == 2, 13);
  return 0;
}
