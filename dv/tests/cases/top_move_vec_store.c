/* ============================================================================
 * top_move_vec_store.c : Indexed vector stores to shared memory in a loop
 * ============================================================================
 * march: zve64x
 */

#include "jv_test.h"

#define CTRL(h)      ((volatile uint64_t *)(JV_HOST_ARGS + 0x400 + 64 * (h)))
#define C_MODE       0
#define C_STOP       1
#define C_PROGRESS   2

#define MODE_STORE   0
#define MODE_LOAD    1

#define ELEMENTS     32
#define INDEX_TCM    JV_TCM(uint64_t, 0x2000)

/* Every element lands in its own 64-byte word, so one vsuxei64 with 32
 * elements sends 32 remote writes */
int main(uint64_t hart)
{
  volatile uint64_t *c = CTRL(hart);
  uint64_t base = JV_SMEM_BASE + 0x10000 + 0x4000 * (hart % 4);
  uint64_t vl;

  for (unsigned i = 0; i < ELEMENTS; i++) {
    INDEX_TCM[i] = ((i * 37) % 256) * 64;
  }
  asm volatile("fence" ::: "memory");
  asm volatile("vsetvli %0, %1, e64, m8, ta, ma\n\t"
               "vle64.v v8, (%2)\n\t"
               "vid.v v16"
               : "=&r"(vl)
               : "r"(ELEMENTS), "r"(INDEX_TCM)
               : "memory");

  /* Unit-stride loads of the same bank, whose responses hold up the
   * acknowledges of the stores */
  if (c[C_MODE] == MODE_LOAD) {
    for (uint64_t i = 0;; i++) {
      asm volatile("vle64.v v0, (%0)" : : "r"(base) : "memory");
      c[C_PROGRESS] = i + 1;
      if ((i & 3) == 3 && c[C_STOP]) {
        break;
      }
    }
    asm volatile("fence" ::: "memory");
    return 0;
  }

  for (uint64_t i = 0;; i++) {
    asm volatile("vadd.vx v24, v16, %0\n\t"
                 "vsuxei64.v v24, (%1), v8"
                 :
                 : "r"(i << 8), "r"(base)
                 : "memory");
    c[C_PROGRESS] = i + 1;
    if ((i & 3) == 3 && c[C_STOP]) {
      break;
    }
  }
  asm volatile("fence" ::: "memory");
  return 0;
}
