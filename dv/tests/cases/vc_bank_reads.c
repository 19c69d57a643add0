/* ============================================================================
 * vc_bank_reads.c : Bank reads behind a fetch from a stalled DRAM port
 * ============================================================================
 * march: zve64x */

#include "jv_test.h"

#define CTRL(h)         ((volatile uint64_t *)(JV_HOST_ARGS + 0x400 + 64 * (h)))
#define C_MODE          0
#define C_STOP          1
#define C_PROGRESS      2
#define C_PARAM         3
#define C_RESULT        4

#define MODE_READER     1
#define MODE_WRITER     2

#define SYNC_BASE       0x03000000ul
#define MBOX(m)         ((volatile uint64_t *)(SYNC_BASE + 0x2000 + 0x40 * (m)))

#define GROUP_WORDS     32
#define GROUPS          2
#define BURSTS          5
#define WORD_MARK       0x50000000ul
#define TCM_COPY        0x00012000ul
#define TCM_START       0x00013000ul
#define READY_MARK      10
#define DONE_MARK       20

/* ----------------------------------------------------------------------------
 * Bursts
 * ----------------------------------------------------------------------------
 * Each burst takes one instruction-cache line and returns from the line after
 * the next one, which holds nothing else and is not cached yet. The line
 * between is never run, so the return line stays out of the cache even where
 * a refill also brings in the following line.
 * A load of the start word, four posted DRAM stores, two strided loads of 32
 * bank words each and the jump end the first line, so the fetch of the return
 * line follows the loads closely. The start word is a TCM word, or a mailbox
 * that holds the last burst in its cached line until the host sends.
 * Arguments: a0 start word, a1 burst number, a2 DRAM result words, a3 a5
 * first bank word of each group, a4 stride. */
#define BURST(n)                                  \
  "  .balign 64\n"                                \
  "  .globl vc_burst" #n "\n"                     \
  "vc_burst" #n ":\n"                             \
  "  .rept 6\n"                                   \
  "  nop\n"                                       \
  "  .endr\n"                                     \
  "  ld    t0, 0(a0)\n"                           \
  "  sd    a1, 0(a2)\n"                           \
  "  sd    a1, 8(a2)\n"                           \
  "  sd    a1, 16(a2)\n"                          \
  "  sd    a1, 24(a2)\n"                          \
  "  li    t1, 32\n"                              \
  "  vsetvli t0, t1, e64, m8, ta, ma\n"           \
  "  vlse64.v v8, (a3), a4\n"                     \
  "  vlse64.v v16, (a5), a4\n"                    \
  "  j     2f\n"                                  \
  "  .balign 64\n"                                \
  "  .rept 16\n"                                  \
  "  nop\n"                                       \
  "  .endr\n"                                     \
  "2:\n"                                          \
  "  li    t1, 0x12000\n"                         \
  "  vse64.v v8, (t1)\n"                          \
  "  addi  t1, t1, 256\n"                         \
  "  vse64.v v16, (t1)\n"                         \
  "  ret\n"                                       \
  "  .balign 64\n"

asm("  .text\n" BURST(0) BURST(1) BURST(2) BURST(3) BURST(4));

typedef void burst_fn(volatile uint64_t *start, uint64_t number, volatile uint64_t *results,
                      uint64_t group0, uint64_t stride, uint64_t group1);

extern burst_fn vc_burst0, vc_burst1, vc_burst2, vc_burst3, vc_burst4;

static burst_fn *const bursts[BURSTS] = {vc_burst0, vc_burst1, vc_burst2, vc_burst3, vc_burst4};

/* ----------------------------------------------------------------------------
 * Roles
 * ---------------------------------------------------------------------------- */
/* Bursts 0 to 3 run at once, the last one when the host sends its start word */
static void reader(volatile uint64_t *c)
{
  volatile uint64_t *results = (volatile uint64_t *)(JV_DRAM_BASE + c[C_PARAM]);
  volatile uint64_t *copy = (volatile uint64_t *)TCM_COPY;
  uint64_t words = GROUP_WORDS * GROUPS;

  for (uint64_t i = 0; i < words; i++) {
    *JV_SMEM(uint64_t, 64 * i) = WORD_MARK + i;
  }
  asm volatile("fence" ::: "memory");

  for (uint64_t b = 0; b < BURSTS; b++) {
    volatile uint64_t *start = (volatile uint64_t *)TCM_START;
    if (b == BURSTS - 1) {
      start = MBOX(0);
      c[C_RESULT] = (uint64_t)vc_burst4 + 128;
      c[C_PROGRESS] = READY_MARK;
    }
    bursts[b](start, b + 1, results + 4 * b, JV_SMEM_BASE, 64, JV_SMEM_BASE + 64 * GROUP_WORDS);
    asm volatile("fence" ::: "memory");
    c[C_PROGRESS] = b + 1;
    for (uint64_t i = 0; i < words; i++) {
      JV_CHECK(copy[i] == WORD_MARK + i, 2 + b);
    }
    for (uint64_t i = 0; i < words; i++) {
      copy[i] = 0;
    }
  }
  for (uint64_t b = 0; b < BURSTS; b++) {
    for (uint64_t k = 0; k < 4; k++) {
      JV_CHECK(results[4 * b + k] == b + 1, 8);
    }
  }
  c[C_PROGRESS] = DONE_MARK;
  while (c[C_STOP] == 0) {
  }
}

/* Four 64-byte DRAM writes per step into a 64 KiB ring */
static void writer(uint64_t hart, volatile uint64_t *c)
{
  uint64_t base = JV_DRAM_BASE + c[C_PARAM];
  for (uint64_t i = 0;; i++) {
    uint64_t addr = base + 256 * (i % 256);
    asm volatile("vsetvli zero, %2, e64, m8, ta, ma\n\t"
                 "vid.v v8\n\t"
                 "vadd.vx v8, v8, %1\n\t"
                 "vse64.v v8, (%0)"
                 :
                 : "r"(addr), "r"((hart << 56) | (i << 8)), "r"(32ul)
                 : "v8", "v9", "v10", "v11", "v12", "v13", "v14", "v15", "memory");
    c[C_PROGRESS] = i + 1;
    if ((i & 7) == 7 && c[C_STOP]) {
      return;
    }
  }
}

int main(uint64_t hart)
{
  volatile uint64_t *c = CTRL(hart);

  switch (c[C_MODE]) {
    case MODE_READER: reader(c); break;
    case MODE_WRITER: writer(hart, c); break;
    default:          break;
  }
  return 0;
}
