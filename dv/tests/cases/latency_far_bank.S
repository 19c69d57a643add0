# ============================================================================
# latency_far_bank.S : Fetch code placed in bank 15 of the shared window
# ============================================================================
# spike-harts: 0
# After reset word w of the shared window sits in bank w mod 16, so offset
# 0x3C0 is bank 15, the farthest from node 0. The code is copied there, made
# visible with fence.i and called.

  .text
  .globl main
main:
  mv    s0, ra
  la    t0, far_code
  li    t1, 0x100003C0
  li    t2, 16
1:
  lw    t3, 0(t0)
  sw    t3, 0(t1)
  addi  t0, t0, 4
  addi  t1, t1, 4
  addi  t2, t2, -1
  bnez  t2, 1b
  fence
  fence.i
  li    t1, 0x100003C0
  jalr  ra, 0(t1)
  mv    ra, s0
  addi  a0, a0, -42
  ret

  .align 6
far_code:
  li    a0, 42
  ret
  .rept 14
  nop
  .endr
