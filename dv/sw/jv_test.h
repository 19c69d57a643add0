/* ============================================================================
 * jv_test.h : Test program constants and helpers
 * ============================================================================ */

#ifndef JV_TEST_H
#define JV_TEST_H

/* Memory layout */
#define JV_TCM_BASE        0x00010000
#define JV_TCM_DATA_TOP    0x00018000
#define JV_STACK_TOP       0x0001F000
#define JV_TRAP_STACK_TOP  0x00020000
#define JV_TREG_BASE       0x02000000
#define JV_SMEM_BASE       0x10000000
#define JV_DRAM_BASE       0x80000000

/* Words the testbench writes before the tiles start, and the exit words */
#define JV_HOST_ARGS       0x8FFFE000
#define JV_TOHOST_BASE     0x8FFFF000

/* Measured figures the testbench prints at the end: a count, then pairs of
 * numerator and denominator */
#define JV_FIGURES         0x8FFFE200
#define JV_FIGURES_MAX     8

/* Trap causes */
#define CAUSE_MISALIGNED_FETCH  0
#define CAUSE_FETCH_ACCESS      1
#define CAUSE_ILLEGAL_INSTR     2
#define CAUSE_BREAKPOINT        3
#define CAUSE_MISALIGNED_LOAD   4
#define CAUSE_LOAD_ACCESS       5
#define CAUSE_MISALIGNED_STORE  6
#define CAUSE_STORE_ACCESS      7
#define CAUSE_USER_ECALL        8
#define CAUSE_MACHINE_ECALL     11

#ifndef __ASSEMBLER__

#include <stdint.h>

#define read_csr(reg) ({ uint64_t v_; asm volatile("csrr %0, " #reg : "=r"(v_)); v_; })
#define write_csr(reg, val) asm volatile("csrw " #reg ", %0" ::"rK"((uint64_t)(val)))
#define set_csr(reg, bit) asm volatile("csrs " #reg ", %0" ::"rK"((uint64_t)(bit)))
#define clear_csr(reg, bit) asm volatile("csrc " #reg ", %0" ::"rK"((uint64_t)(bit)))

/* Host arguments: number of started tiles and their mask */
struct jv_host_args {
  uint64_t tiles;
  uint64_t mask;
};

#define JV_ARGS ((volatile struct jv_host_args *)JV_HOST_ARGS)

static inline uint64_t hartid(void) { return read_csr(mhartid); }

void jv_exit(uint64_t code) __attribute__((noreturn));

/* Fail with a code unless the condition holds */
#define JV_CHECK(cond, code) \
  do {                       \
    if (!(cond)) {           \
      jv_exit(code);         \
    }                        \
  } while (0)

/* Trap handler hook: returns the PC to resume at */
uint64_t jv_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs);

/* Publishes figure index as value / scale for the testbench to print */
static inline void jv_figure(unsigned index, uint64_t value, uint64_t scale) {
  volatile uint64_t *words = (volatile uint64_t *)JV_FIGURES;
  words[1 + 2 * index] = value;
  words[2 + 2 * index] = scale;
  if (words[0] < index + 1) words[0] = index + 1;
}

#define JV_TCM(type, offset) ((volatile type *)(JV_TCM_BASE + (offset)))
#define JV_SMEM(type, offset) ((volatile type *)(JV_SMEM_BASE + (offset)))

#endif
#endif
