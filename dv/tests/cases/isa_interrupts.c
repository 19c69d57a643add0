/* ============================================================================
 * isa_interrupts.c : Timer and software interrupts through the tile registers
 * ============================================================================
 * Self-checking: Spike's CLINT sits elsewhere and counts differently. */

#include "jv_test.h"

#define MTIME     ((volatile uint64_t *)(JV_TREG_BASE + 0x000))
#define MTIMECMP  ((volatile uint64_t *)(JV_TREG_BASE + 0x008))
#define MSIP      ((volatile uint32_t *)(JV_TREG_BASE + 0x010))
#define MTIMECMP_LO ((volatile uint32_t *)(JV_TREG_BASE + 0x008))
#define MTIMECMP_HI ((volatile uint32_t *)(JV_TREG_BASE + 0x00c))

#define IRQ_MSI   3
#define IRQ_MTI   7
#define IRQ_BUSERR 16
#define MIP_BUSERR (1ul << IRQ_BUSERR)
#define MIP_MSIP  (1ul << IRQ_MSI)
#define MIP_MTIP  (1ul << IRQ_MTI)
#define INTERRUPT (1ul << 63)
#define MSTATUS_MIE  (1ul << 3)
#define MSTATUS_MPIE (1ul << 7)
#define MSTATUS_MPP  (3ul << 11)
#define SPIN      20000

static volatile uint64_t causes[16];
static volatile uint64_t epcs[16];
static volatile uint64_t times[16];
static volatile uint64_t status_in_trap[16];
static volatile uint64_t traps;
static volatile uint64_t user_done;
static volatile uint64_t user_resume;

uint64_t jv_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  uint64_t n = traps;
  if (n < 16) {
    causes[n] = cause;
    epcs[n] = epc;
    times[n] = *MTIME;
    status_in_trap[n] = read_csr(mstatus);
  }
  traps = n + 1;

  if (cause == (INTERRUPT | IRQ_MTI)) {
    *MTIMECMP = ~0ul;
    return epc;
  }
  if (cause == (INTERRUPT | IRQ_MSI)) {
    *MSIP = 0;
    return epc;
  }
  if (cause == (INTERRUPT | IRQ_BUSERR)) {
    write_csr(0x7c1, 0);
    return epc;
  }
  if (cause == CAUSE_USER_ECALL) {
    user_done = 1;
    set_csr(mstatus, MSTATUS_MPP);
    return user_resume;
  }
  jv_exit(0x100 + (cause & 0xff));
}

/* Spins until the trap count reaches n; returns 0 on a time-out */
static int wait_traps(uint64_t n)
{
  for (int i = 0; i < SPIN; i++) {
    if (traps >= n) {
      return 1;
    }
  }
  return 0;
}

/* U-mode code: spins until the M-mode timer handler has run, then returns
   through ecall. It touches t0 to t2 only. */
extern char user_spin[];

asm(".text\n"
    "user_spin:\n"
    "  la   t0, traps\n"
    "1: ld  t1, 0(t0)\n"
    "  li   t2, 3\n"
    "  beq  t1, t2, 1b\n"
    "  ecall\n"
    "2: j   2b\n");

int main(uint64_t hart)
{
  uint64_t t0, t1, n;

  /* Reset values and a running mtime */
  JV_CHECK(*MTIMECMP == ~0ul, 1);
  JV_CHECK((*MSIP & 1) == 0, 2);
  JV_CHECK((read_csr(mip) & (MIP_MSIP | MIP_MTIP)) == 0, 3);
  t0 = *MTIME;
  for (volatile int i = 0; i < 20; i++) {
  }
  t1 = *MTIME;
  JV_CHECK(t1 > t0, 4);

  /* Word halves of mtimecmp */
  *MTIMECMP_LO = 0x12345678;
  *MTIMECMP_HI = 0x00abcdef;
  JV_CHECK(*MTIMECMP == 0x00abcdef12345678ul, 5);
  JV_CHECK(*MTIMECMP_HI == 0x00abcdef, 6);
  *MTIMECMP = ~0ul;

  /* Pending but disabled: mip shows it, nothing is taken */
  write_csr(mie, 0);
  set_csr(mstatus, MSTATUS_MIE);
  *MTIMECMP = 0;
  for (volatile int i = 0; i < 20; i++) {
  }
  JV_CHECK((read_csr(mip) & MIP_MTIP) != 0, 10);
  *MSIP = 1;
  for (volatile int i = 0; i < 20; i++) {
  }
  JV_CHECK((read_csr(mip) & MIP_MSIP) != 0, 11);
  JV_CHECK(traps == 0, 12);

  /* Both enabled in mie with MIE clear: still nothing, then the software
     interrupt is taken first */
  clear_csr(mstatus, MSTATUS_MIE);
  write_csr(mie, MIP_MSIP | MIP_MTIP);
  for (volatile int i = 0; i < 20; i++) {
  }
  JV_CHECK(traps == 0, 13);
  set_csr(mstatus, MSTATUS_MIE);
  JV_CHECK(wait_traps(2), 14);
  JV_CHECK(causes[0] == (INTERRUPT | IRQ_MSI), 15);
  JV_CHECK(causes[1] == (INTERRUPT | IRQ_MTI), 16);
  /* In the handler MIE is clear and MPIE holds the old MIE */
  JV_CHECK((status_in_trap[0] & (MSTATUS_MIE | MSTATUS_MPIE)) == MSTATUS_MPIE, 17);
  JV_CHECK((read_csr(mstatus) & MSTATUS_MIE) != 0, 18);
  JV_CHECK((read_csr(mip) & (MIP_MSIP | MIP_MTIP)) == 0, 19);

  /* Timer in the future: taken once mtime reaches mtimecmp, not before */
  n = traps;
  t0 = *MTIME + 300;
  *MTIMECMP = t0;
  JV_CHECK(wait_traps(n + 1), 20);
  JV_CHECK(causes[n] == (INTERRUPT | IRQ_MTI), 21);
  JV_CHECK(times[n] >= t0, 22);
  JV_CHECK(epcs[n] >= JV_DRAM_BASE && epcs[n] < JV_DRAM_BASE + 0x100000, 23);

  /* wfi with the interrupt enabled in mie but MIE clear resumes without a
     trap once the interrupt is pending */
  clear_csr(mstatus, MSTATUS_MIE);
  n = traps;
  *MTIMECMP = *MTIME + 100;
  asm volatile("wfi");
  for (int i = 0; i < SPIN && !(read_csr(mip) & MIP_MTIP); i++) {
  }
  JV_CHECK((read_csr(mip) & MIP_MTIP) != 0, 30);
  JV_CHECK(traps == n, 31);
  *MTIMECMP = ~0ul;
  JV_CHECK((read_csr(mip) & MIP_MTIP) == 0, 32);

  /* In U mode machine interrupts are taken whatever MIE says */
  write_csr(pmpaddr0, 0x3ffffffff);
  write_csr(pmpcfg0, 0x0f);
  JV_CHECK(traps == 3, 40);
  *MTIMECMP = *MTIME + 200;
  asm volatile("la t0, 1f\n"
               "sd t0, %0\n"
               "csrw mepc, %1\n"
               "li t0, 0x1800\n"
               "csrc mstatus, t0\n"
               "mret\n"
               "1:\n"
               : "=m"(user_resume)
               : "r"((uint64_t)user_spin)
               : "t0", "t1", "t2", "memory");
  JV_CHECK(traps == 5 && user_done == 1, 41);
  JV_CHECK(causes[3] == (INTERRUPT | IRQ_MTI), 42);
  JV_CHECK((status_in_trap[3] & MSTATUS_MPP) == 0, 43);
  JV_CHECK(causes[4] == CAUSE_USER_ECALL, 44);
  JV_CHECK((read_csr(mip) & MIP_MTIP) == 0, 45);

  /* Bus-error interrupt: pending while mbuserrcause is not zero */
  write_csr(mie, MIP_BUSERR);
  JV_CHECK(read_csr(mie) == MIP_BUSERR, 50);
  JV_CHECK((read_csr(mip) & MIP_BUSERR) == 0, 51);
  clear_csr(mstatus, MSTATUS_MIE);
  write_csr(0x7c0, 0x10000040);
  write_csr(0x7c1, 1);
  JV_CHECK(read_csr(0x7c1) == 1 && read_csr(0x7c0) == 0x10000040, 52);
  JV_CHECK((read_csr(mip) & MIP_BUSERR) != 0, 53);
  n = traps;
  set_csr(mstatus, MSTATUS_MIE);
  JV_CHECK(wait_traps(n + 1), 54);
  JV_CHECK(causes[n] == (INTERRUPT | IRQ_BUSERR), 55);
  JV_CHECK(read_csr(0x7c1) == 0 && (read_csr(mip) & MIP_BUSERR) == 0, 56);
  JV_CHECK(traps == n + 1, 57);
  return 0;
}
