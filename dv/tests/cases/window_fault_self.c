/* ============================================================================
 * window_fault_self.c : Faults that Spike's memory map cannot show
 * ============================================================================
 * Fetch from the TCM, AMOs and LR/SC on the DRAM window and tile register
 * offsets past 4 KiB. Self-checking. */

#include "jv_test.h"

static volatile uint64_t last_cause;
static volatile uint64_t last_tval;
static volatile uint64_t traps;

uint64_t jv_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  last_cause = cause;
  last_tval = tval;
  traps++;
  if (cause == CAUSE_FETCH_ACCESS) {
    return regs[1];
  }
  return epc + 4;
}

#define EXPECT(n, cause, tval, code)                                                     \
  JV_CHECK(traps == (n) && last_cause == (cause) && last_tval == (uint64_t)(tval), code)

int main(uint64_t hart)
{
  volatile uint32_t *tcm_code = JV_TCM(uint32_t, 0x400);
  volatile uint64_t *dram = (volatile uint64_t *)0x80300000ul;
  uint64_t value = 0;

  /* ret placed in the TCM, which is not executable */
  tcm_code[0] = 0x00008067;
  asm volatile("fence.i" ::: "memory");
  asm volatile("jalr ra, 0(%0)" ::"r"(tcm_code) : "ra", "memory");
  EXPECT(1, CAUSE_FETCH_ACCESS, tcm_code, 1);

  /* AMO, LR and SC on the DRAM window */
  *dram = 5;
  asm volatile("amoadd.d %0, %2, (%1)" : "=r"(value) : "r"(dram), "r"(1ul) : "memory");
  EXPECT(2, CAUSE_STORE_ACCESS, dram, 2);
  asm volatile("lr.d %0, (%1)" : "=r"(value) : "r"(dram) : "memory");
  EXPECT(3, CAUSE_LOAD_ACCESS, dram, 3);
  asm volatile("sc.d %0, %2, (%1)" : "=r"(value) : "r"(dram), "r"(1ul) : "memory");
  EXPECT(4, CAUSE_STORE_ACCESS, dram, 4);
  JV_CHECK(*dram == 5, 5);

  /* Tile register region is 4 KiB */
  asm volatile("ld %0, 0(%1)" : "=r"(value) : "r"(0x02001000ul) : "memory");
  EXPECT(5, CAUSE_LOAD_ACCESS, 0x02001000ul, 6);

  /* Address with bit 63 set */
  asm volatile("sw %0, 0(%1)" ::"r"(value), "r"(0x8000000010000000ul) : "memory");
  EXPECT(6, CAUSE_STORE_ACCESS, 0x8000000010000000ul, 7);
  return 0;
}
