/* ============================================================================
 * sync_doorbell_irq.c : Tile doorbell, external interrupt and host ring
 * ============================================================================ */

#include "jv_test.h"

/* Control block per hart, shared with the testbench */
#define CTRL(h)      ((volatile uint64_t *)(JV_HOST_ARGS + 0x400 + 64 * (h)))
#define C_STEP       2
#define C_TRAPS      4
#define C_COUNT      5
#define C_BELL       6

#define DOORBELL     ((volatile uint64_t *)0x03003000ul)

#define IRQ_MEI      11
#define MIP_MEIP     (1ul << IRQ_MEI)
#define MIE_MEIE     (1ul << IRQ_MEI)
#define MSTATUS_MIE  (1ul << 3)
#define INTERRUPT    (1ul << 63)
#define SPIN         400000
#define HOLD         400
#define CLEAR_POLLS  20

/* Statics sit in DRAM and are shared by every hart, so the count is kept
   in the hart's own TCM */
#define TRAPS        JV_TCM(uint64_t, 0x100)

uint64_t jv_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)tval;
  (void)regs;
  if (cause != (INTERRUPT | IRQ_MEI)) {
    jv_exit(0x100 + (cause & 0xff));
  }
  volatile uint64_t *c = CTRL(read_csr(mhartid));
  uint64_t bell = *DOORBELL;
  c[C_BELL] = bell;
  if (bell != 1) {
    jv_exit(0x20);
  }
  *TRAPS = *TRAPS + 1;
  c[C_TRAPS] = *TRAPS;
  return epc;
}

static void pause(uint64_t cycles)
{
  for (uint64_t i = 0; i < cycles; i++) {
    asm volatile("nop");
  }
}

/* Polls mip.MEIP until it reads as wanted; returns 0 after limit polls */
static int wait_meip(uint64_t want, uint64_t limit)
{
  for (uint64_t i = 0; i < limit; i++) {
    if (((read_csr(mip) & MIP_MEIP) != 0) == want) {
      return 1;
    }
  }
  return 0;
}

/* Polls mip.MEIP and loads DOORBELL once it is set. The loop and the load
   share one cache line, so the load does not wait on an instruction fetch
   from DRAM. */
static uint64_t take_on_meip(void)
{
  uint64_t bell;
  asm volatile(".balign 64\n"
               "1: csrr t0, mip\n"
               "   srli t0, t0, 11\n"
               "   andi t0, t0, 1\n"
               "   beqz t0, 1b\n"
               "   ld   %0, 0(%1)\n"
               : "=r"(bell)
               : "r"(DOORBELL)
               : "t0", "memory");
  return bell;
}

int main(uint64_t hart)
{
  volatile uint64_t *c = CTRL(hart);
  *TRAPS = 0;

  /* Interrupts on, external source masked */
  clear_csr(mie, MIE_MEIE);
  set_csr(mstatus, MSTATUS_MIE);
  c[C_STEP] = 1;

  /* Masked ring: pending bit only, cleared by the DOORBELL load */
  JV_CHECK(take_on_meip() == 1, 4);
  JV_CHECK(wait_meip(0, CLEAR_POLLS), 5);
  pause(HOLD);
  JV_CHECK(*TRAPS == 0, 3);
  JV_CHECK(*DOORBELL == 0, 6);
  c[C_STEP] = 2;

  /* Enabled rings, one trap each */
  uint64_t rings = c[C_COUNT];
  set_csr(mie, MIE_MEIE);
  c[C_STEP] = 3;
  for (uint64_t i = 0; i < SPIN && *TRAPS < rings; i++) {
    asm volatile("nop");
  }
  JV_CHECK(*TRAPS == rings, 7);
  pause(HOLD);
  JV_CHECK(*TRAPS == rings, 8);
  JV_CHECK(*DOORBELL == 0, 9);
  clear_csr(mie, MIE_MEIE);

  /* Ring the host */
  *DOORBELL = 1;
  c[C_STEP] = 4;
  return 0;
}
