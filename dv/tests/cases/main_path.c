/* ============================================================================
 * main_path.c : TCM, every shared bank and DRAM from every hart
 * ============================================================================
 * spike-harts: 0-15
 *
 * Each hart touches only its own words: word 16*h + b of the shared window,
 * which sits in bank b after reset, its own TCM and its own DRAM page, so a
 * single-hart run of Spike sees the same values. */

#include "jv_test.h"

#define BANKS 16
#define DRAM_PAGE(h) (0x80200000ul + 4096ul * (h))

static uint64_t mix(uint64_t x)
{
  x ^= x >> 29;
  x *= 0xbf58476d1ce4e5b9ul;
  x ^= x >> 32;
  return x;
}

int main(uint64_t hart)
{
  volatile uint64_t *tcm = JV_TCM(uint64_t, 0x100);
  volatile uint64_t *dram = (volatile uint64_t *)DRAM_PAGE(hart);
  uint64_t sum = 0;

  /* TCM */
  for (int i = 0; i < 32; i++) {
    tcm[i] = mix(hart * 1000 + i);
  }
  for (int i = 0; i < 32; i++) {
    JV_CHECK(tcm[i] == mix(hart * 1000 + i), 1);
    sum += tcm[i];
  }

  /* Every bank, one word each, with every access size */
  for (int b = 0; b < BANKS; b++) {
    uint64_t offset = 64ul * (BANKS * hart + b);
    volatile uint64_t *d = JV_SMEM(uint64_t, offset);
    volatile uint32_t *w = JV_SMEM(uint32_t, offset + 8);
    volatile uint16_t *s = JV_SMEM(uint16_t, offset + 16);
    volatile uint8_t *c = JV_SMEM(uint8_t, offset + 24);
    d[0] = mix(sum + b);
    w[0] = (uint32_t)(hart << 16 | b);
    s[0] = (uint16_t)(0xa500 | b);
    c[0] = (uint8_t)(hart + b);
    c[1] = 0x5a;
    JV_CHECK(d[0] == mix(sum + b), 2);
    JV_CHECK(w[0] == (uint32_t)(hart << 16 | b), 3);
    JV_CHECK(s[0] == (uint16_t)(0xa500 | b), 4);
    JV_CHECK(c[0] == (uint8_t)(hart + b) && c[1] == 0x5a, 5);
    sum += d[0] + w[0] + s[0] + c[0];
  }

  /* AMO and LR/SC on the hart's own word of bank 5 */
  {
    volatile uint64_t *a = JV_SMEM(uint64_t, 64ul * (BANKS * hart + 5) + 32);
    uint64_t old, result;
    *a = 10;
    asm volatile("amoadd.d %0, %2, (%1)" : "=r"(old) : "r"(a), "r"(5ul) : "memory");
    JV_CHECK(old == 10 && *a == 15, 6);
    asm volatile("lr.d %0, (%1)" : "=r"(old) : "r"(a) : "memory");
    asm volatile("sc.d %0, %2, (%1)" : "=r"(result) : "r"(a), "r"(old + 1) : "memory");
    JV_CHECK(result == 0 && *a == 16, 7);
  }

  /* DRAM page */
  for (int i = 0; i < 64; i++) {
    dram[i] = sum + i;
  }
  for (int i = 0; i < 64; i++) {
    JV_CHECK(dram[i] == sum + i, 8);
  }
  return 0;
}
