/* ============================================================================
 * review_dram_backpressure.c : Shared reads during an AXI READY stall
 * ============================================================================ */

#include "jv_test.h"

#define FIRST_WRITER      1
#define LAST_WRITER       4
#define FIRST_READER      5
#define LAST_READER       8
#define WRITERS           (LAST_WRITER - FIRST_WRITER + 1)

#define STORES            512
#define STREAM_BASE       0x80200000ul
#define STREAM_STRIDE     0x00040000ul
#define BUFFER_OFFSET     0x1000 /* word 64, bank 0 after reset */
#define BUFFER_WORDS      16     /* one doubleword in every bank */
#define DONE_OFFSET       0x2000 /* bank 0 */
#define WARM_OFFSET       0x2040 /* bank 1 */
#define WARMUP_SWEEPS     4

/* Limits: a reader's longest gap, and the writer stall that shows the AXI
   stall really happened */
#define GAP_LIMIT         200
#define STALL_EVIDENCE    1000

/* Results, one block of words per hart, read back by the testbench log */
#define RESULT(h, i)      (((volatile uint64_t *)(JV_HOST_ARGS + 0x800))[(h) * 4 + (i)])

static volatile uint64_t ready __attribute__((section(".data"))) = 0;

static inline uint64_t cycles(void)
{
  uint64_t value;
  asm volatile("csrr %0, mcycle" : "=r"(value)::"memory");
  return value;
}

static inline uint64_t pattern(uint64_t index) { return 0x5A00000000000000ul | (index << 8) | index; }

static int writer(uint64_t hart)
{
  volatile uint64_t *stream = (volatile uint64_t *)(STREAM_BASE + (hart - FIRST_WRITER) * STREAM_STRIDE);
  volatile uint64_t *done = JV_SMEM(uint64_t, DONE_OFFSET);
  volatile uint64_t *warm = JV_SMEM(uint64_t, WARM_OFFSET);
  uint64_t before, after, longest = 0, readers = 0;

  /* Stream only once every reader is warmed up */
  while (ready == 0) {
  }
  while (readers < LAST_READER - FIRST_READER + 1) {
    readers = 0;
    for (uint64_t r = 0; r <= LAST_READER - FIRST_READER; r++) {
      readers += warm[r];
    }
  }

  before = cycles();
  for (uint64_t i = 0; i < STORES; i++) {
    stream[i * 8] = (hart << 32) | i;
    after = cycles();
    if (after - before > longest) {
      longest = after - before;
    }
    before = after;
  }
  asm volatile("fence" ::: "memory");
  done[hart - FIRST_WRITER] = 1;
  asm volatile("fence" ::: "memory");

  RESULT(hart, 0) = longest;
  asm volatile("fence" ::: "memory");
  JV_CHECK(stream[0] == (hart << 32), 0x20);
  JV_CHECK(stream[(STORES - 1) * 8] == ((hart << 32) | (STORES - 1)), 0x21);
  JV_CHECK(longest >= STALL_EVIDENCE, 0x22);
  return 0;
}

static int reader(uint64_t hart)
{
  volatile uint64_t *buffer = JV_SMEM(uint64_t, BUFFER_OFFSET);
  volatile uint64_t *done = JV_SMEM(uint64_t, DONE_OFFSET);
  volatile uint64_t *warm = JV_SMEM(uint64_t, WARM_OFFSET);
  uint64_t before, after, longest = 0, loads = 0, finished = 0, sweeps = 0;

  /* The first reader fills the buffer and clears the done words */
  if (hart == FIRST_READER) {
    for (uint64_t w = 0; w < BUFFER_WORDS; w++) {
      buffer[w * 8] = pattern(w);
    }
    for (uint64_t w = 0; w < WRITERS; w++) {
      done[w] = 0;
    }
    for (uint64_t r = 0; r <= LAST_READER - FIRST_READER; r++) {
      warm[r] = 0;
    }
    asm volatile("fence" ::: "memory");
    ready = 1;
    asm volatile("fence" ::: "memory");
  } else {
    while (ready == 0) {
    }
  }

  /* Warm-up sweeps bring the loop into the instruction cache, so that no
     fetch goes to DRAM while the gaps are measured. Every sweep runs the same
     code, and the longest gap restarts when the warm-up ends. */
  before = cycles();
  while (finished < WRITERS) {
    finished = 0;
    for (uint64_t w = 0; w < BUFFER_WORDS; w++) {
      uint64_t value = buffer[w * 8];
      after = cycles();
      if (value != pattern(w)) {
        jv_exit(0x30);
      }
      if (after - before > longest) {
        longest = after - before;
      }
      before = after;
    }
    for (uint64_t w = 0; w < WRITERS; w++) {
      finished += done[w];
      after = cycles();
      if (after - before > longest) {
        longest = after - before;
      }
      before = after;
    }
    loads += BUFFER_WORDS + WRITERS;
    sweeps++;
    if (sweeps == WARMUP_SWEEPS) {
      longest = 0;
      warm[hart - FIRST_READER] = 1;
    }
  }

  RESULT(hart, 0) = longest;
  RESULT(hart, 1) = loads;
  asm volatile("fence" ::: "memory");
  JV_CHECK(finished == WRITERS, 0x31);
  JV_CHECK(longest < GAP_LIMIT, 0x32);
  return 0;
}

int main(uint64_t hart)
{
  JV_CHECK(((JV_ARGS->mask >> FIRST_WRITER) & 0xFF) == 0xFF, 0x10);

  if (hart >= FIRST_WRITER && hart <= LAST_WRITER) {
    return writer(hart);
  }
  if (hart >= FIRST_READER && hart <= LAST_READER) {
    return reader(hart);
  }
  return 0;
}
