/* ============================================================================
 * tile_ctrl.c : Counting loop for host halt, resume and start
 * ============================================================================
 * The testbench watches the words below in DRAM while it halts, resumes and
 * restarts the tile through its control registers. */

#include "jv_test.h"

#define WORDS        ((volatile uint64_t *)(JV_HOST_ARGS + 0x100))
#define W_ENTRIES    0
#define W_COUNT      1
#define W_ALT_PC     2

extern char alt_entry[];

/* Second entry point, reached only by a host START. It keeps nothing from
   the interrupted program except the stack pointer it sets itself. */
asm(".text\n"
    "  .balign 64\n"
    "  .globl alt_entry\n"
    "alt_entry:\n"
    "  li   sp, 0x1F000\n"
    "  li   t0, 0x8FFFE118\n"
    "  li   t1, 0xa17\n"
    "  sd   t1, 0(t0)\n"
    "  fence\n"
    "  li   a0, 0\n"
    "  j    jv_exit\n");

int main(uint64_t hart)
{
  WORDS[W_ENTRIES] = WORDS[W_ENTRIES] + 1;
  WORDS[W_ALT_PC] = (uint64_t)alt_entry;
  asm volatile("fence" ::: "memory");
  for (;;) {
    WORDS[W_COUNT] = WORDS[W_COUNT] + 1;
    for (volatile int i = 0; i < 8; i++) {
    }
  }
}
