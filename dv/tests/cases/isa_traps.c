/* ============================================================================
 * isa_traps.c : Synchronous trap causes, ecall and mret, M and U modes
 * ============================================================================
 * spike-harts: 0 */

#include "jv_test.h"

static volatile uint64_t causes[32];
static volatile uint64_t tvals[32];
static volatile uint64_t epcs[32];
static volatile uint64_t traps;
static volatile uint64_t user_done;

uint64_t jv_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  causes[traps] = cause;
  tvals[traps] = tval;
  epcs[traps] = epc;
  traps++;
  if (cause == CAUSE_USER_ECALL) {
    /* Back to M mode at the return address of the user call */
    user_done = regs[10];
    set_csr(mstatus, 3ul << 11);
    return regs[1];
  }
  if (cause == CAUSE_FETCH_ACCESS) {
    return regs[1];
  }
  return epc + 4;
}

/* Runs in U mode; its ecall carries the result */
static void __attribute__((noinline)) user_code(void)
{
  uint64_t value;
  asm volatile("csrr %0, mstatus" : "=r"(value)); /* illegal in U mode */
  asm volatile("mret");                           /* illegal in U mode */
  asm volatile("li a0, 77\n ecall" ::: "a0", "memory");
  for (;;) {
  }
}

static void enter_user(void (*code)(void))
{
  /* PMP entry 0: all of the low 4 GiB, read, write and execute */
  write_csr(pmpaddr0, 0x3ffffffff);
  write_csr(pmpcfg0, 0x0f);
  clear_csr(mstatus, 3ul << 11);
  write_csr(mepc, (uint64_t)code);
  asm volatile("la ra, 1f\n mret\n 1:" ::: "ra", "memory");
}

int main(uint64_t hart)
{
  volatile uint64_t *tcm = JV_TCM(uint64_t, 0x2000);
  uint64_t value = 0;
  uint64_t n = 0;

  /* Illegal instruction, breakpoint, ecall from M */
  asm volatile(".word 0xffffffff");
  n++;
  JV_CHECK(traps == n && causes[n - 1] == CAUSE_ILLEGAL_INSTR, 1);
  asm volatile("ebreak");
  n++;
  JV_CHECK(traps == n && causes[n - 1] == CAUSE_BREAKPOINT, 2);
  asm volatile("ecall");
  n++;
  JV_CHECK(traps == n && causes[n - 1] == CAUSE_MACHINE_ECALL, 3);

  /* Misaligned loads and stores of every size */
  asm volatile("lh %0, 1(%1)" : "=r"(value) : "r"(tcm));
  asm volatile("lw %0, 2(%1)" : "=r"(value) : "r"(tcm));
  asm volatile("ld %0, 4(%1)" : "=r"(value) : "r"(tcm));
  asm volatile("lwu %0, 1(%1)" : "=r"(value) : "r"(tcm));
  asm volatile("sh %0, 3(%1)" ::"r"(value), "r"(tcm));
  asm volatile("sw %0, 6(%1)" ::"r"(value), "r"(tcm));
  asm volatile("sd %0, 12(%1)" ::"r"(value), "r"(tcm));
  asm volatile("amoadd.w %0, %2, (%1)" : "=r"(value) : "r"((uint64_t)tcm + 2), "r"(1ul));
  n += 8;
  JV_CHECK(traps == n, 4);
  JV_CHECK(causes[n - 8] == CAUSE_MISALIGNED_LOAD && tvals[n - 8] == (uint64_t)tcm + 1, 5);
  JV_CHECK(causes[n - 2] == CAUSE_MISALIGNED_STORE && tvals[n - 2] == (uint64_t)tcm + 12, 6);

  /* Misaligned jump target */
  asm volatile("la t0, 1f\n addi t0, t0, 2\n jalr ra, 0(t0)\n 1: nop\n nop" ::: "t0", "ra");
  n++;
  JV_CHECK(traps == n && causes[n - 1] == CAUSE_MISALIGNED_FETCH, 7);

  /* U mode: two illegal instructions, then ecall back to M */
  enter_user(user_code);
  n += 3;
  JV_CHECK(traps == n && user_done == 77, 8);
  JV_CHECK(causes[n - 3] == CAUSE_ILLEGAL_INSTR && causes[n - 2] == CAUSE_ILLEGAL_INSTR, 9);
  JV_CHECK(causes[n - 1] == CAUSE_USER_ECALL, 10);

  /* Vector instructions are illegal until the vector unit is built */
  return 0;
}
