/* ============================================================================
 * top_reconfig.c : Traffic, barrier and mailbox roles per hart
 * ============================================================================ */

#include "jv_test.h"

/* Control block per hart, written by the testbench before the start */
#define CTRL(h)      ((volatile uint64_t *)(JV_HOST_ARGS + 0x400 + 64 * (h)))
#define C_MODE       0
#define C_STOP       1
#define C_PROGRESS   2
#define C_PARAM      3
#define C_RESULT     4
#define C_COUNT      5
#define C_DELAY      6
#define C_FLAGS      7

#define FLAG_CHECK   1

enum {
  MODE_IDLE,
  MODE_CHECKED,
  MODE_FREE,
  MODE_BARRIER,
  MODE_SEND,
  MODE_RECEIVE,
  MODE_FAULTS,
  MODE_AMO,
  MODE_DRAM
};

#define SYNC_BASE       0x03000000ul
#define BARRIER(b)      ((volatile uint64_t *)(SYNC_BASE + 0x1000 + 0x40 * (b)))
#define MBOX(m)         ((volatile uint64_t *)(SYNC_BASE + 0x2000 + 0x40 * (m)))
#define MBOX_STATUS(m)  ((volatile uint64_t *)(SYNC_BASE + 0x2008 + 0x40 * (m)))
#define SLOT(h)         JV_SMEM(uint64_t, 0x1000 + 0x100 * (h))
#define AMO_WORDS       JV_SMEM(uint64_t, 0x8000)
#define DRAM_SCRATCH(h) ((volatile uint64_t *)(0x80400000ul + 0x1000 * (h)))

#define MAX_SENDERS     128

static volatile uint64_t traps;
static volatile uint64_t last_cause;
static volatile uint64_t last_tval;

uint64_t jv_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if ((int64_t)cause < 0) {
    jv_exit(0x200 + (cause & 0xff));
  }
  traps++;
  last_cause = cause;
  last_tval = tval;
  return epc + 4;
}

static void pause(uint64_t cycles)
{
  for (uint64_t i = 0; i < cycles; i++) {
    asm volatile("nop");
  }
}

/* ============================================================================
 * Shared-memory traffic
 * ============================================================================
 * Stores, loads and AMOs to the hart's own words. Checked traffic needs a
 * partition that does not change while it runs. */
static void traffic(uint64_t hart, volatile uint64_t *c, int checked)
{
  volatile uint64_t *slot = SLOT(hart);
  uint64_t count = 0;

  slot[8] = 0;
  for (uint64_t i = 0;; i++) {
    uint64_t value = (hart << 48) ^ (i * 0x9e3779b97f4a7c15ul);
    uint64_t old;
    slot[i % 4] = value;
    uint64_t seen = slot[i % 4];
    asm volatile("amoadd.d %0, %2, (%1)" : "=r"(old) : "r"(&slot[8]), "r"(1ul) : "memory");
    if (checked) {
      JV_CHECK(seen == value, 2);
      JV_CHECK(old == count, 3);
    }
    count++;
    c[C_PROGRESS] = i + 1;
    if ((i & 7) == 7 && c[C_STOP]) {
      return;
    }
  }
}

/* AMOs spread over the first words of every bank of a 16-bank window */
static void amo_traffic(uint64_t hart, volatile uint64_t *c)
{
  for (uint64_t i = 0;; i++) {
    volatile uint64_t *word = AMO_WORDS + 8 * (i % 16) + (hart % 8);
    uint64_t old;
    asm volatile("amoadd.d %0, %2, (%1)" : "=r"(old) : "r"(word), "r"(1ul) : "memory");
    c[C_PROGRESS] = i + 1;
    if ((i & 15) == 15 && c[C_STOP]) {
      return;
    }
  }
}

/* Posted DRAM stores and loads, which an AXI stall holds in the tile */
static void dram_traffic(uint64_t hart, volatile uint64_t *c)
{
  volatile uint64_t *words = DRAM_SCRATCH(hart);
  for (uint64_t i = 0;; i++) {
    words[i % 64] = i;
    JV_CHECK(words[i % 64] == i, 5);
    c[C_PROGRESS] = i + 1;
    if ((i & 7) == 7 && c[C_STOP]) {
      return;
    }
  }
}

/* ============================================================================
 * Synchronization
 * ============================================================================ */
static void barriers(volatile uint64_t *c)
{
  uint64_t barrier = c[C_PARAM] & 3;
  uint64_t last = 0;
  for (uint64_t i = 0; c[C_COUNT] == 0 || i < c[C_COUNT]; i++) {
    uint64_t generation = *BARRIER(barrier);
    if (i > 0 && (c[C_FLAGS] & FLAG_CHECK)) {
      JV_CHECK(generation == ((last + 1) & 0xffff), 4);
    }
    last = generation;
    c[C_RESULT] = generation;
    c[C_PROGRESS] = i + 1;
    pause(c[C_DELAY]);
    if (c[C_COUNT] == 0 && c[C_STOP]) {
      return;
    }
  }
}

static void sends(uint64_t hart, volatile uint64_t *c)
{
  uint64_t mbox = c[C_PARAM] & 3;
  for (uint64_t i = 0; i < c[C_COUNT]; i++) {
    *MBOX(mbox) = (hart << 56) | (mbox << 48) | i;
    c[C_PROGRESS] = i + 1;
    pause(c[C_DELAY]);
  }
}

/* Every sender's words arrive in its own order */
static void receives(volatile uint64_t *c)
{
  static uint64_t next[MAX_SENDERS];
  uint64_t mbox = c[C_PARAM] & 3;
  uint64_t sum = 0;
  for (uint64_t i = 0; i < c[C_COUNT]; i++) {
    uint64_t word = *MBOX(mbox);
    uint64_t sender = (word >> 56) & (MAX_SENDERS - 1);
    uint64_t sequence = word & 0xffffffffffffull;
    JV_CHECK(sequence == next[sender], 6);
    next[sender]++;
    sum += word;
    c[C_RESULT] = sum;
    c[C_PROGRESS] = i + 1;
    pause(c[C_DELAY]);
  }
}

/* Accesses the synchronization unit answers with an error */
static void faults(volatile uint64_t *c)
{
  uint64_t value = 0;
  *BARRIER(0) = 1;
  JV_CHECK(traps == 1 && last_cause == CAUSE_STORE_ACCESS, 7);
  *MBOX_STATUS(1) = 1;
  JV_CHECK(traps == 2 && last_cause == CAUSE_STORE_ACCESS, 8);
  value = *(volatile uint64_t *)(SYNC_BASE + 0x800);
  JV_CHECK(traps == 3 && last_cause == CAUSE_LOAD_ACCESS, 9);
  value = *(volatile uint64_t *)(SYNC_BASE + 0x1020);
  JV_CHECK(traps == 4 && last_cause == CAUSE_LOAD_ACCESS, 10);
  asm volatile("amoadd.d %0, %2, (%1)" : "=r"(value) : "r"(BARRIER(0)), "r"(1ul) : "memory");
  JV_CHECK(traps == 5 && last_cause == CAUSE_STORE_ACCESS, 11);
  c[C_RESULT] = traps;
  c[C_PROGRESS] = 1;
}

int main(uint64_t hart)
{
  volatile uint64_t *c = CTRL(hart);

  switch (c[C_MODE]) {
    case MODE_CHECKED: traffic(hart, c, 1); break;
    case MODE_FREE:    traffic(hart, c, 0); break;
    case MODE_BARRIER: barriers(c); break;
    case MODE_SEND:    sends(hart, c); break;
    case MODE_RECEIVE: receives(c); break;
    case MODE_FAULTS:  faults(c); break;
    case MODE_AMO:     amo_traffic(hart, c); break;
    case MODE_DRAM:    dram_traffic(hart, c); break;
    default:           break;
  }
  return 0;
}
