# ============================================================================
# top_move_icache.S : Two partitions' code at one shared-window address
# ============================================================================

#include "jv_test.h"

#define ROLES        (JV_HOST_ARGS + 0x400)
#define C_PARAM      24
#define C_RESULT     32
#define C_COUNT      40
#define MARKS        (JV_HOST_ARGS + 0x800)
#define PASSES       8
#define IMAGE_A      1
#define IMAGE_B      2
#define MARK_A       0xAAA0
#define MARK_B       0xBBB0

# Each hart copies the image its parameter names to offset 0 of its own
# partition's window and ends. The testbench then starts a tile at that
# address. The DRAM addresses of both images are published for the runs
# from DRAM.
  .text
  .globl main
main:
  csrr  t0, mhartid
  slli  t0, t0, 6
  li    s0, ROLES
  add   s0, s0, t0
  la    s1, image_a
  la    s2, image_b
  sd    s1, C_RESULT(s0)
  sd    s2, C_COUNT(s0)
  ld    t0, C_PARAM(s0)
  li    t1, IMAGE_A
  beq   t0, t1, 1f
  li    t1, IMAGE_B
  li    a0, 1
  bne   t0, t1, 3f
  la    s1, image_b
  la    s2, image_end

  # Copy
1:
  li    s3, JV_SMEM_BASE
2:
  ld    t0, 0(s1)
  sd    t0, 0(s3)
  addi  s1, s1, 8
  addi  s3, s3, 8
  bltu  s1, s2, 2b
  fence
  fence.i
  li    a0, 0
3:
  ret

# ============================================================================
# Images
# ============================================================================
# Four cache lines, each storing its own mark to the DRAM result block. The
# last line also stores the pass count, and after PASSES passes a done mark
# follows and the image spins in place. The code is position independent
# and its lines start on 64-byte boundaries, so it takes four whole lines
# wherever it is copied to.
.macro image mark
  li    t0, MARKS
  li    t1, 0
  li    t2, PASSES
1:
  li    t3, \mark + 0
  sd    t3, 0(t0)
  j     2f
  .balign 64
2:
  li    t3, \mark + 1
  sd    t3, 8(t0)
  j     3f
  .balign 64
3:
  li    t3, \mark + 2
  sd    t3, 16(t0)
  j     4f
  .balign 64
4:
  li    t3, \mark + 3
  sd    t3, 24(t0)
  addi  t1, t1, 1
  sd    t1, 32(t0)
  blt   t1, t2, 1b
  fence
  li    t3, \mark + 4
  sd    t3, 40(t0)
5:
  j     5b
  .balign 64
.endm

  .balign 64
image_a:
  image MARK_A
image_b:
  image MARK_B
image_end:
