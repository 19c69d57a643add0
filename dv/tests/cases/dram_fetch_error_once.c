/* ============================================================================
 * dram_fetch_error_once.c : Fetch error on one line, then a clean retry
 * ============================================================================
 * Run with +axi_err_once=08000000:08000040, so the first read of the line at
 * tile address 0x8800_0000 answers SLVERR and later reads succeed.
 * Self-checking. */

#include "jv_test.h"

#define CODE        0x88000000ul
#define INSN_LI_A0  0x05a00513u /* addi a0, zero, 90 */
#define INSN_RET    0x00008067u /* jalr zero, 0(ra) */

static volatile uint64_t fetch_faults;
static volatile uint64_t fault_epc;
static volatile uint64_t fault_tval;

/* The fault returns to the faulting pc, so the fetch is retried once. A
 * second fault means the error stuck to the line and would loop forever. */
uint64_t jv_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause != CAUSE_FETCH_ACCESS) {
    jv_exit(0x100 + (cause & 0xff));
  }
  fetch_faults++;
  fault_epc = epc;
  fault_tval = tval;
  if (fetch_faults > 1) {
    jv_exit(0x200 + fetch_faults);
  }
  return epc;
}

int main(uint64_t hart)
{
  volatile uint32_t *code = (volatile uint32_t *)CODE;
  uint64_t (*call)(void) = (uint64_t (*)(void))CODE;
  uint64_t value;

  (void)hart;

  /* Code written through the DRAM window, where writes never fail */
  code[0] = INSN_LI_A0;
  code[1] = INSN_RET;
  asm volatile("fence rw, rw\n\tfence.i" ::: "memory");

  /* First fetch fails: instruction access fault at the line, then the retry */
  value = call();
  JV_CHECK(fetch_faults == 1, 1);
  JV_CHECK(fault_epc == CODE, 2);
  JV_CHECK(fault_tval == CODE, 3);
  JV_CHECK(value == 90, 4);

  /* From the cache, then refetched after fence.i, both clean */
  value = call();
  JV_CHECK(value == 90 && fetch_faults == 1, 5);
  asm volatile("fence.i" ::: "memory");
  value = call();
  JV_CHECK(value == 90 && fetch_faults == 1, 6);
  return 0;
}
