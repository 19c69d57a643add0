/* ============================================================================
 * fir_tcm_mac_rate.c : 64-tap int16 FIR from the TCM and its MAC rate
 * ============================================================================
 * spike-harts: 0
 * march: zve64x
 */

#include "jv_test.h"

#define FIR_TAPS        64
#define FIR_BLOCK       64
#define FIR_PEAK_MACS   8

/* ============================================================================
 * Kernel
 * ============================================================================
 * y[n] = sum over t of h[t] * x[n + t], for blocks * 64 outputs. Each block of
 * 64 outputs is one e16 m4 register group: per tap one vle16 and one
 * vwmacc.vx into the e32 m8 accumulator in v16. x must hold
 * blocks * 64 + 63 samples. Including this file with FIR_KERNEL_ONLY defined
 * gives the kernel alone. */
void fir_int16(const int16_t *x, const int16_t *h, int32_t *y, unsigned blocks) {
  for (unsigned b = 0; b < blocks; b++) {
    const int16_t *xp = x + b * FIR_BLOCK;
    int32_t *yp = y + b * FIR_BLOCK;
    uint64_t vl;
    asm volatile("vsetvli %0, %1, e32, m8, ta, ma\n\t"
                 "vmv.v.i v16, 0\n\t"
                 "vsetvli %0, %1, e16, m4, ta, ma"
                 : "=&r"(vl)
                 : "r"(FIR_BLOCK));
    for (unsigned t = 0; t < FIR_TAPS; t += 4) {
      asm volatile(
          "vle16.v v4, (%[x])\n\t"
          "vwmacc.vx v16, %[h0], v4\n\t"
          "vle16.v v8, (%[x1])\n\t"
          "vwmacc.vx v16, %[h1], v8\n\t"
          "vle16.v v4, (%[x2])\n\t"
          "vwmacc.vx v16, %[h2], v4\n\t"
          "vle16.v v8, (%[x3])\n\t"
          "vwmacc.vx v16, %[h3], v8"
          :
          : [x] "r"(xp + t), [x1] "r"(xp + t + 1), [x2] "r"(xp + t + 2), [x3] "r"(xp + t + 3),
            [h0] "r"((int64_t)h[t]), [h1] "r"((int64_t)h[t + 1]), [h2] "r"((int64_t)h[t + 2]),
            [h3] "r"((int64_t)h[t + 3])
          : "memory");
    }
    asm volatile("vsetvli %0, %1, e32, m8, ta, ma\n\t"
                 "vse32.v v16, (%2)"
                 : "=&r"(vl)
                 : "r"(FIR_BLOCK), "r"(yp)
                 : "memory");
  }
}

#ifndef FIR_KERNEL_ONLY

/* ============================================================================
 * Test
 * ============================================================================ */
#define FIR_BLOCKS      8
#define FIR_OUTPUTS     (FIR_BLOCKS * FIR_BLOCK)
#define FIR_TARGET_PCT  85

#define X_TCM  JV_TCM(int16_t, 0x2000)
#define H_TCM  JV_TCM(int16_t, 0x2800)
#define Y_TCM  JV_TCM(int32_t, 0x3000)

static int32_t expected[FIR_OUTPUTS];

/* Scalar reference, kept out of the vectorizer */
__attribute__((optimize("no-tree-vectorize"))) static void fir_reference(
    const volatile int16_t *x, const volatile int16_t *h, int32_t *y) {
  for (unsigned n = 0; n < FIR_OUTPUTS; n++) {
    int32_t sum = 0;
    for (unsigned t = 0; t < FIR_TAPS; t++) sum += (int32_t)h[t] * (int32_t)x[n + t];
    y[n] = sum;
  }
}

static inline uint64_t cycles(void) {
  uint64_t value;
  asm volatile("csrr %0, mcycle" : "=r"(value)::"memory");
  return value;
}

__attribute__((optimize("no-tree-vectorize"))) int main(uint64_t hart) {
  (void)hart;
  uint64_t seed = 0x2545f4914f6cdd1dull;
  for (unsigned i = 0; i < FIR_OUTPUTS + FIR_TAPS; i++) {
    seed = seed * 6364136223846793005ull + 1442695040888963407ull;
    X_TCM[i] = (int16_t)(seed >> 48);
  }
  for (unsigned t = 0; t < FIR_TAPS; t++) {
    seed = seed * 6364136223846793005ull + 1442695040888963407ull;
    H_TCM[t] = (int16_t)(seed >> 52);
  }
  fir_reference(X_TCM, H_TCM, expected);

  /* One warm-up pass fills the instruction cache, the second is measured */
  fir_int16((const int16_t *)X_TCM, (const int16_t *)H_TCM, (int32_t *)Y_TCM, 1);
  asm volatile("fence" ::: "memory");
  uint64_t start = cycles();
  fir_int16((const int16_t *)X_TCM, (const int16_t *)H_TCM, (int32_t *)Y_TCM, FIR_BLOCKS);
  asm volatile("fence" ::: "memory");
  uint64_t elapsed = cycles() - start;

  for (unsigned n = 0; n < FIR_OUTPUTS; n++) JV_CHECK(Y_TCM[n] == expected[n], 1);

  /* MAC rate against the peak of 8 per cycle */
  uint64_t macs = (uint64_t)FIR_OUTPUTS * FIR_TAPS;
  jv_figure(0, macs, elapsed * FIR_PEAK_MACS);
  JV_CHECK(macs * 100 >= elapsed * FIR_PEAK_MACS * FIR_TARGET_PCT, 2);
  return 0;
}

#endif
