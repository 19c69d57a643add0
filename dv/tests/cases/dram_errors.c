/* ============================================================================
 * dram_errors.c : SLVERR on a remote load and on a posted store
 * ============================================================================
 * Run with the AXI range 0x0800_0000 to 0x0800_1000 answering SLVERR, which
 * is tile address 0x8800_0000 onwards. Self-checking. */

#include "jv_test.h"

#define BAD_LOAD  0x88000000ul
#define BAD_STORE 0x88000040ul
#define MIE_BUSERR (1ul << 16)
#define MSTATUS_MIE (1ul << 3)

static volatile uint64_t load_faults;
static volatile uint64_t bus_errors;
static volatile uint64_t error_addr;
static volatile uint64_t error_cause;

uint64_t jv_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause == CAUSE_LOAD_ACCESS && tval == BAD_LOAD) {
    load_faults++;
    return epc + 4;
  }
  if (cause == ((1ul << 63) | 16)) {
    bus_errors++;
    error_addr = read_csr(0x7c0);
    error_cause = read_csr(0x7c1);
    write_csr(0x7c1, 0);
    return epc;
  }
  jv_exit(0x100 + (cause & 0xff));
}

int main(uint64_t hart)
{
  volatile uint64_t *load = (volatile uint64_t *)BAD_LOAD;
  volatile uint64_t *store = (volatile uint64_t *)BAD_STORE;
  uint64_t value;

  /* Remote load: precise access fault, destination untouched */
  value = 0x1234;
  asm volatile("ld %0, 0(%1)" : "+r"(value) : "r"(load) : "memory");
  JV_CHECK(load_faults == 1, 1);
  JV_CHECK(value == 0x1234, 2);

  /* Posted store: bus-error interrupt with the address and kind latched */
  JV_CHECK(read_csr(0x7c1) == 0, 3);
  set_csr(mie, MIE_BUSERR);
  set_csr(mstatus, MSTATUS_MIE);
  *store = 0x5555;
  asm volatile("fence" ::: "memory");
  for (int i = 0; i < 2000 && bus_errors == 0; i++) {
    asm volatile("nop");
  }
  clear_csr(mstatus, MSTATUS_MIE);
  JV_CHECK(bus_errors == 1, 4);
  JV_CHECK(error_addr == BAD_STORE, 5);
  JV_CHECK((error_cause & 3) == 1, 6);
  JV_CHECK(read_csr(0x7c1) == 0, 7);
  JV_CHECK((read_csr(mip) & MIE_BUSERR) == 0, 8);

  /* Traffic outside the range still works */
  volatile uint64_t *good = (volatile uint64_t *)0x88002000ul;
  *good = 77;
  JV_CHECK(*good == 77, 9);
  return 0;
}
