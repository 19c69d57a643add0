# ============================================================================
# vec_overlap_eew.S : Destination over a source of another EEW
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

# Each case reloads the operands, so the overlapped register starts at the
# byte layout, then writes it once at another width before the case, so that
# the layouts of the source and of the old destination differ from the tag.
.macro prime vreg, sew
  vsetvli t0, zero, e\sew, m1, tu, mu
  vadd.vi \vreg, \vreg, 1
.endm

  .text
  .globl main
main:
  li    a1, 0x7edcba9876543201
  li    a2, 3
  li    a3, -3

  # Widening, destination top registers over the narrow source
  vload_operands
  vcfg  16, m1
  vwadd.vv v8, v9, v10
  vdump v8, 2
  vwaddu.vv v12, v13, v14, v0.t
  vdump v12, 2
  prime v19, 32
  vcfg  8, m2
  vwsub.vv v16, v18, v20
  vdump v16, 4
  vload_operands
  vcfg  8, m4
  vwsubu.vv v16, v20, v8, v0.t
  vdump v16, 8
  vcfg  16, m1, 0
  vwadd.vv v24, v25, v26
  vdump v24, 2

  # Wide vs2 with the narrow vs1 in the top of the destination
  vload_operands
  vcfg  16, m1
  vwadd.wv v8, v10, v9
  vdump v8, 2
  vcfg  8, m2
  vwsubu.wv v12, v16, v14, v0.t
  vdump v12, 4

  # Multiply. A multiply-add would read its narrow source register also as
  # part of the wide accumulator, which RVV 1.0 reserves.
  vload_operands
  vcfg  32, m1
  vwmul.vx v10, v11, a1, v0.t
  vdump v10, 2
  vcfg  16, m1
  vwmulu.vv v12, v13, v14
  vdump v12, 2
  vcfg  8, m2
  vwmulsu.vx v20, v22, a3, v0.t
  vdump v20, 4

  # Extension, the source in the top registers
  vload_operands
  vcfg  32, m4
  vzext.vf2 v8, v10
  vdump v8, 4
  vsext.vf4 v12, v15, v0.t
  vdump v12, 4
  vcfg  64, m8
  vzext.vf8 v16, v23
  vdump v16, 8

  # Narrowing into the lowest registers of the wide source
  vload_operands
  vcfg  16, m1
  vnsrl.wi v8, v8, 3
  vdump v8, 1
  vcfg  8, m2
  vnsra.wv v12, v12, v18, v0.t
  vdump v12, 2
  vcfg  16, m4
  vnclipu.wi v16, v16, 1
  vdump v16, 4
  vsat_read
  vcfg  32, mf2
  vnsrl.wx v24, v24, a2, v0.t
  vdump v24, 1

  # Mask results into the lowest register of their source
  vload_operands
  vcfg  16, m2
  vmseq.vv v8, v8, v10
  vdump v8, 1
  vcfg  8, m1
  vmslt.vx v12, v12, a1, v0.t
  vdump v12, 1
  vcfg  32, m8
  vmsgtu.vi v16, v16, 5
  vdump v16, 1
  vcfg  16, m2
  vmadc.vvm v24, v24, v26, v0
  vdump v24, 1
  vcfg  64, m2
  vmsne.vv v28, v28, v30, v0.t
  vdump v28, 1

  li    a0, 0
  ret

  vec_data 0x5eed0178
