/* ============================================================================
 * top_perf_move.c : FIR stream, scalar or vector traffic, per hart
 * ============================================================================
 * march: zve64x
 */

#define FIR_KERNEL_ONLY
#include "fir_tcm_mac_rate.c"

#define CTRL(h)      ((volatile uint64_t *)(JV_HOST_ARGS + 0x400 + 64 * (h)))
#define C_MODE       0
#define C_STOP       1
#define C_PROGRESS   2

enum { MODE_IDLE, MODE_FIR, MODE_FREE, MODE_VECTOR };

/* Each hart streams its own samples and results in its partition's window */
#define X_SMEM(h)    JV_SMEM(int16_t, 0x10000 + 0x1000 * ((h) % 8))
#define Y_SMEM(h)    JV_SMEM(int32_t, 0x18000 + 0x1000 * ((h) % 8))
#define H_TCM        JV_TCM(int16_t, 0x2800)
#define SLOT(h)      JV_SMEM(uint64_t, 0x1000 + 0x100 * (h))
#define AREA(h)      JV_SMEM(uint64_t, 0x20000 + 0x1000 * ((h) % 8))
#define AREA_WORDS   512
#define GROUP_WORDS  32

static void fir_stream(uint64_t hart, volatile uint64_t *c)
{
  uint64_t seed = 0x2545f4914f6cdd1dull ^ hart;
  volatile int16_t *x = X_SMEM(hart);
  for (unsigned i = 0; i < FIR_BLOCK + FIR_TAPS; i++) {
    seed = seed * 6364136223846793005ull + 1442695040888963407ull;
    x[i] = (int16_t)(seed >> 48);
  }
  for (unsigned t = 0; t < FIR_TAPS; t++) {
    seed = seed * 6364136223846793005ull + 1442695040888963407ull;
    H_TCM[t] = (int16_t)(seed >> 52);
  }
  asm volatile("fence" ::: "memory");
  for (uint64_t i = 0;; i++) {
    fir_int16((const int16_t *)x, (const int16_t *)H_TCM, (int32_t *)Y_SMEM(hart), 1);
    c[C_PROGRESS] = i + 1;
    if (c[C_STOP]) {
      return;
    }
  }
}

static void traffic(uint64_t hart, volatile uint64_t *c)
{
  volatile uint64_t *slot = SLOT(hart);
  for (uint64_t i = 0;; i++) {
    uint64_t old;
    slot[i % 4] = i;
    (void)slot[(i + 1) % 4];
    asm volatile("amoadd.d %0, %2, (%1)" : "=r"(old) : "r"(&slot[8]), "r"(1ul) : "memory");
    c[C_PROGRESS] = i + 1;
    if ((i & 7) == 7 && c[C_STOP]) {
      return;
    }
  }
}

/* Two 256-byte loads and two 256-byte stores per pass, each store taking the
 * register the other load filled, so a pass keeps 16 requests in flight */
static void vector_traffic(uint64_t hart, volatile uint64_t *c)
{
  uint64_t *area = (uint64_t *)AREA(hart);
  uint64_t vl;
  asm volatile("vsetvli %0, %1, e64, m8, ta, ma\n\t"
               "vmv.v.i v0, 0\n\t"
               "vmv.v.i v8, 0"
               : "=&r"(vl)
               : "r"(GROUP_WORDS));
  for (unsigned w = 0; w < AREA_WORDS; w += GROUP_WORDS) {
    asm volatile("vse64.v v0, (%0)" : : "r"(area + w) : "memory");
  }
  for (uint64_t i = 0;; i++) {
    uint64_t *low = area + GROUP_WORDS * (i % 4);
    uint64_t *high = low + AREA_WORDS / 2;
    asm volatile("vle64.v v0, (%0)\n\t"
                 "vse64.v v8, (%1)\n\t"
                 "vle64.v v8, (%2)\n\t"
                 "vse64.v v0, (%3)"
                 :
                 : "r"(low), "r"(high), "r"(low + 4 * GROUP_WORDS), "r"(high + 4 * GROUP_WORDS)
                 : "memory");
    if ((i & 15) == 15) {
      c[C_PROGRESS] = i + 1;
      if (c[C_STOP]) {
        return;
      }
    }
  }
}

int main(uint64_t hart)
{
  volatile uint64_t *c = CTRL(hart);
  if (c[C_MODE] == MODE_FIR) {
    fir_stream(hart, c);
  } else if (c[C_MODE] == MODE_FREE) {
    traffic(hart, c);
  } else if (c[C_MODE] == MODE_VECTOR) {
    vector_traffic(hart, c);
  }
  return 0;
}
