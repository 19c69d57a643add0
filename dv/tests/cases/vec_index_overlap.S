# ============================================================================
# vec_index_overlap.S : Indexed loads over their own index group
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# Byte offsets i * \step into the operand table at index width \eew, in the
# index group \vreg of \lmul. Offsets are multiples of the data width.
.macro index_ramp vreg, eew, lmul, step
  vsetvli t0, zero, e\eew, \lmul, tu, mu
  vid.v \vreg
  li    t1, \step
  vmul.vx \vreg, \vreg, t1
.endm

  .text
  .globl main
main:
  la    a1, vec_table

  # Destination is the lowest register of a wider index group
  vload_operands
  index_ramp v4, 32, m2, 6
  vsetivli t0, 13, e16, m1, tu, mu
  vluxei32.v v4, (a1), v4
  vdump v4, 1

  vload_operands
  index_ramp v4, 32, m2, 10
  vsetivli t0, 16, e16, m1, tu, mu
  vloxei32.v v4, (a1), v4, v0.t
  vdump v4, 1

  vload_operands
  index_ramp v8, 64, m8, 2
  vsetivli t0, 29, e16, m2, tu, mu
  vluxei64.v v8, (a1), v8, v0.t
  vdump v8, 2

  vload_operands
  index_ramp v16, 64, m4, 14
  vsetivli t0, 5, e16, m1, tu, mu
  vluxei64.v v16, (a1), v16
  vdump v16, 1

  # Only the first register is reached, the second keeps every byte
  index_ramp v16, 64, m4, 12
  vsetivli t0, 5, e32, m2, tu, mu
  vluxei64.v v16, (a1), v16
  vdump v16, 2

  # Fractional destination
  vload_operands
  index_ramp v20, 16, m1, 3
  vsetivli t0, 11, e8, mf2, tu, mu
  vluxei16.v v20, (a1), v20, v0.t
  vdump v20, 1

  # Narrow index group in the highest register of the destination
  vload_operands
  index_ramp v27, 8, m1, 4
  vsetivli t0, 29, e32, m4, tu, mu
  vluxei8.v v24, (a1), v27, v0.t
  vdump v24, 4

  vload_operands
  index_ramp v14, 16, m2, 8
  vsetivli t0, 17, e64, m8, tu, mu
  vloxei16.v v8, (a1), v14
  vdump v8, 8

  # Fully masked, so no element is written
  vload_operands
  index_ramp v12, 32, m2, 2
  vmxor.mm v0, v0, v0
  vsetivli t0, 12, e16, m1, tu, mu
  vluxei32.v v12, (a1), v12, v0.t
  vdump v12, 1

  li    a0, 0
  ret

  vec_data 0x5eed0179
