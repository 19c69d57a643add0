/* ============================================================================
 * smem_bw_uniform.c : Uniform random 64-byte vector reads from every tile
 * ============================================================================
 * spike-harts: 0
 * march: zve64x
 */

#include "jv_test.h"

#define READS           512
#define READ_BYTES      64
#define PEAK_BYTES      256
#define TARGET_PCT      70
#define MAX_TILES       16

#define SMEM_BYTES      0x00200000
#define ADDR_TCM        JV_TCM(uint64_t, 0x4000)

/* Control words and one cycle count per tile in the last 20 lines of the
 * window, which the random reads leave out */
#define CTRL_LINES      20
#define W_GO            JV_SMEM(uint64_t, SMEM_BYTES - 0x500)
#define W_ARRIVED       JV_SMEM(uint64_t, SMEM_BYTES - 0x4C0)
#define W_START         JV_SMEM(uint64_t, SMEM_BYTES - 0x480)
#define W_FINISHED      JV_SMEM(uint64_t, SMEM_BYTES - 0x440)
#define W_CYCLES(t)     JV_SMEM(uint64_t, SMEM_BYTES - 0x400 + 64 * (t))

#define MAGIC_GO        0x6f67206e6f770a21ull
#define MAGIC_START     0x7374617274210a0aull

static inline uint64_t cycles(void) {
  uint64_t value;
  asm volatile("csrr %0, mcycle" : "=r"(value)::"memory");
  return value;
}

static inline void fence(void) { asm volatile("fence" ::: "memory"); }

/* Sixteen independent 64-byte loads per round, one to each register pair,
 * so that no load waits for an older one to release its registers */
static void read_all(const volatile uint64_t *addresses) {
  uint64_t vl;
  asm volatile("vsetvli %0, %1, e64, m2, ta, ma" : "=r"(vl) : "r"(8));
  for (unsigned i = 0; i < READS; i += 16) {
    asm volatile(
        "vle64.v v0, (%0)\n\t"
        "vle64.v v2, (%1)\n\t"
        "vle64.v v4, (%2)\n\t"
        "vle64.v v6, (%3)\n\t"
        "vle64.v v8, (%4)\n\t"
        "vle64.v v10, (%5)\n\t"
        "vle64.v v12, (%6)\n\t"
        "vle64.v v14, (%7)"
        :
        : "r"(addresses[i]), "r"(addresses[i + 1]), "r"(addresses[i + 2]),
          "r"(addresses[i + 3]), "r"(addresses[i + 4]), "r"(addresses[i + 5]),
          "r"(addresses[i + 6]), "r"(addresses[i + 7])
        : "memory");
    asm volatile(
        "vle64.v v16, (%0)\n\t"
        "vle64.v v18, (%1)\n\t"
        "vle64.v v20, (%2)\n\t"
        "vle64.v v22, (%3)\n\t"
        "vle64.v v24, (%4)\n\t"
        "vle64.v v26, (%5)\n\t"
        "vle64.v v28, (%6)\n\t"
        "vle64.v v30, (%7)"
        :
        : "r"(addresses[i + 8]), "r"(addresses[i + 9]), "r"(addresses[i + 10]),
          "r"(addresses[i + 11]), "r"(addresses[i + 12]), "r"(addresses[i + 13]),
          "r"(addresses[i + 14]), "r"(addresses[i + 15])
        : "memory");
  }
  fence();
}

__attribute__((optimize("no-tree-vectorize"))) int main(uint64_t hart) {
  uint64_t tiles = JV_ARGS->tiles;
  /* Spike runs one hart without host arguments */
  if (tiles == 0) tiles = 1;

  /* Random 64-byte aligned addresses below the control words */
  uint64_t seed = 0x9e3779b97f4a7c15ull ^ (hart * 0x100000001b3ull);
  for (unsigned i = 0; i < READS; i++) {
    seed = seed * 6364136223846793005ull + 1442695040888963407ull;
    ADDR_TCM[i] = JV_SMEM_BASE + ((seed >> 24) % (SMEM_BYTES / READ_BYTES - CTRL_LINES)) * READ_BYTES;
  }

  /* Start together: tile 0 clears the words, the others check in */
  if (hart == 0) {
    *W_ARRIVED = 0;
    *W_FINISHED = 0;
    *W_START = 0;
    fence();
    *W_GO = MAGIC_GO;
    fence();
    while (*W_ARRIVED != tiles - 1) {
    }
    *W_START = MAGIC_START;
    fence();
  } else {
    while (*W_GO != MAGIC_GO) {
    }
    __atomic_fetch_add(W_ARRIVED, 1, __ATOMIC_SEQ_CST);
    while (*W_START != MAGIC_START) {
    }
  }

  uint64_t start = cycles();
  read_all(ADDR_TCM);
  uint64_t elapsed = cycles() - start;
  *W_CYCLES(hart) = elapsed;
  fence();
  __atomic_fetch_add(W_FINISHED, 1, __ATOMIC_SEQ_CST);
  if (hart != 0) return 0;

  /* The slowest tile bounds the window in which all reads happened */
  while (*W_FINISHED != tiles) {
  }
  uint64_t window = 0;
  for (unsigned t = 0; t < MAX_TILES; t++) {
    if ((JV_ARGS->mask >> t) & 1) {
      uint64_t c = *W_CYCLES(t);
      if (c > window) window = c;
    }
  }
  if (tiles == 1 && JV_ARGS->mask == 0) window = elapsed;
  uint64_t bytes = tiles * READS * READ_BYTES;
  jv_figure(0, bytes, window * PEAK_BYTES);
  fence();
  JV_CHECK(bytes * 100 >= window * PEAK_BYTES * TARGET_PCT || tiles < MAX_TILES, 2);
  JV_CHECK(tiles == MAX_TILES || JV_ARGS->mask == 0, 3);
  return 0;
}
