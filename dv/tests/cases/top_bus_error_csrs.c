/* ============================================================================
 * top_bus_error_csrs.c : Bus-error CSRs after failed stores and loads
 * ============================================================================
 * march: zve64x
 *
 * Run with the AXI range 0x0800_0000 to 0x0800_1000 answering SLVERR to reads
 * and writes, which is tile address 0x8800_0000 onwards. Self-checking,
 * because Spike has neither the bus-error CSRs nor failing memory. */

#include "jv_test.h"

#define KIND_STORE        0x1
#define KIND_VLOAD        0x2
#define KIND_VSTORE       0x3
#define OVERRUN           0x100
#define MIP_BUSERR        (1ul << 16)

/* Failing 64-byte words */
#define BAD_STORE         0x88000000ul
#define BAD_VSTORE        0x88000200ul
#define BAD_VLOAD         0x88000400ul
#define BAD_VSTORE_LATE   0x88000600ul

#define SETTLE_LOOPS      100

/* A failed check is recorded and the run goes on, so one run gives the
 * result of every case. The first failure is the exit code. */
static uint64_t first_failure;

static void expect(int ok, uint64_t code)
{
  if (!ok && first_failure == 0) {
    first_failure = code;
  }
}

static void settle(void)
{
  for (int i = 0; i < SETTLE_LOOPS; i++) {
    asm volatile("nop");
  }
}

static uint64_t cause(void) { return read_csr(0x7c1); }
static uint64_t address(void) { return read_csr(0x7c0); }
static uint64_t pending(void) { return read_csr(mip) & MIP_BUSERR; }

static void clear_and_expect(uint64_t code)
{
  write_csr(0x7c1, 0);
  expect(cause() == 0, code);
  expect(pending() == 0, code + 1);
}

/* One 64-byte unit-stride access, vl 8 at SEW 64 and LMUL 2 */
static uint64_t vector_store(uint64_t word)
{
  uint64_t vl;
  asm volatile("vsetvli %0, %1, e64, m2, ta, ma\n\t"
               "vmv.v.i v8, 3\n\t"
               "vse64.v v8, (%2)\n\t"
               "fence"
               : "=&r"(vl)
               : "r"(8), "r"(word)
               : "memory");
  return vl;
}

static uint64_t vector_load(uint64_t word)
{
  uint64_t vl;
  asm volatile("vsetvli %0, %1, e64, m2, ta, ma\n\t"
               "vmv.v.i v8, 3\n\t"
               "vle64.v v8, (%2)\n\t"
               "fence"
               : "=&r"(vl)
               : "r"(8), "r"(word)
               : "memory");
  return vl;
}

static uint64_t nonzero_elements(void)
{
  uint64_t vl, count;
  asm volatile("vsetvli %0, %2, e64, m2, ta, ma\n\t"
               "vmsne.vi v0, v8, 0\n\t"
               "vcpop.m %1, v0"
               : "=&r"(vl), "=&r"(count)
               : "r"(8)
               : "memory");
  return count;
}

int main(uint64_t hart)
{
  /* The interrupt stays masked and the pending bit is polled */
  clear_csr(mie, MIP_BUSERR);
  expect(cause() == 0, 1);
  expect(pending() == 0, 2);

  /* Two posted scalar stores */
  asm volatile("sd zero, 0(%0)\n\t"
               "fence\n\t"
               "sd zero, 0x80(%0)\n\t"
               "fence"
               :
               : "r"(BAD_STORE)
               : "memory");
  settle();
  expect(cause() == (KIND_STORE | OVERRUN), 3);
  expect(address() == BAD_STORE, 4);
  expect(pending() != 0, 5);
  clear_and_expect(6);

  /* Retired vector store */
  expect(vector_store(BAD_VSTORE) == 8, 8);
  settle();
  expect(cause() == KIND_VSTORE, 9);
  expect(address() == BAD_VSTORE, 10);
  expect(pending() != 0, 11);
  clear_and_expect(12);

  /* Retired vector load, failed elements read as zero */
  expect(vector_load(BAD_VLOAD) == 8, 14);
  settle();
  expect(cause() == KIND_VLOAD, 15);
  expect(address() == BAD_VLOAD, 16);
  expect(pending() != 0, 17);
  expect(nonzero_elements() == 0, 18);

  /* Vector store while the load's error is still held */
  expect(vector_store(BAD_VSTORE_LATE) == 8, 19);
  settle();
  expect(cause() == (KIND_VLOAD | OVERRUN), 20);
  expect(address() == BAD_VLOAD, 21);
  expect(pending() != 0, 22);
  clear_and_expect(23);

  return first_failure;
}
