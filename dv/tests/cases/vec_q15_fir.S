# ============================================================================
# vec_q15_fir.S : Q15 filter kernels with vsmul and vnclip
# ============================================================================
# spike-harts: 0
# march: zve64x

#include "vec_test.h"

#define FIR_TAPS     16
#define FIR_OUT      64
#define FIR_BLOCK    32

  .text
  .globl main
main:
  li    a0, FIR_BLOCK
  .irp mode, 0, 1, 2, 3
    csrwi vcsr, \mode << 1
    call  fir_vsmul
    csrr  t4, vcsr
    csrwi vcsr, \mode << 1
    call  fir_vwmacc
    csrr  t4, vcsr
  .endr

  # Masked output: only the even samples of the last block are written
  la    a4, fir_even
  vsetivli t1, 4, e64, m1, tu, mu
  vle64.v v0, (a4)
  csrwi vcsr, 0
  call  fir_masked
  csrr  t4, vcsr
  li    a0, 0
  j     jv_exit

# ============================================================================
# Kernels
# ============================================================================
# y[n] = sum over k of h[k] x[n + k], in blocks of FIR_BLOCK outputs. The
# first kernel rounds every product to Q15 with vsmul and accumulates with
# saturating adds. The second keeps Q30 sums in 32 bits and rounds once with
# vnclip.
fir_vsmul:
  la    s2, fir_x
  li    s3, FIR_OUT / FIR_BLOCK
3:
  vsetvli t0, a0, e16, m2, ta, ma
  vmv.v.i v8, 0
  la    s4, fir_h
  mv    s5, s2
  li    s6, FIR_TAPS
4:
  lh    t1, 0(s4)
  vle16.v v12, (s5)
  vsmul.vx v16, v12, t1
  vsadd.vv v8, v8, v16
  addi  s4, s4, 2
  addi  s5, s5, 2
  addi  s6, s6, -1
  bnez  s6, 4b
  vdump v8, 2
  addi  s2, s2, 2 * FIR_BLOCK
  addi  s3, s3, -1
  bnez  s3, 3b
  ret

fir_vwmacc:
  la    s2, fir_x
  li    s3, FIR_OUT / FIR_BLOCK
3:
  vsetvli t0, a0, e32, m4, ta, ma
  vmv.v.i v16, 0
  vsetvli t0, a0, e16, m2, ta, ma
  la    s4, fir_h
  mv    s5, s2
  li    s6, FIR_TAPS
4:
  lh    t1, 0(s4)
  vle16.v v12, (s5)
  vwmacc.vx v16, t1, v12
  addi  s4, s4, 2
  addi  s5, s5, 2
  addi  s6, s6, -1
  bnez  s6, 4b
  vnclip.wi v8, v16, 15
  vdump v8, 2
  vdump v16, 4
  addi  s2, s2, 2 * FIR_BLOCK
  addi  s3, s3, -1
  bnez  s3, 3b
  ret

fir_masked:
  la    s2, fir_x + 2 * FIR_BLOCK
  vsetvli t0, a0, e16, m2, tu, mu
  vmv.v.i v8, -1
  vmv.v.i v20, 0
  la    s4, fir_h
  mv    s5, s2
  li    s6, FIR_TAPS
4:
  lh    t1, 0(s4)
  vle16.v v12, (s5)
  vsmul.vx v16, v12, t1, v0.t
  vsadd.vv v20, v20, v16, v0.t
  addi  s4, s4, 2
  addi  s5, s5, 2
  addi  s6, s6, -1
  bnez  s6, 4b
  vdump v20, 2
  vdump v8, 2
  ret

# ============================================================================
# Data
# ============================================================================
# Taps include -1.0 (0x8000), so vsmul saturates on samples of -1.0. Two
# full-scale runs in the samples drive the sums into saturation.
  .data
  .balign 64
fir_h:
  .half 0x8000, 0x4000, 0x2000, 0x7fff, 0xc000, 0x1234, 0xedcb, 0x0001
  .half 0x6000, 0xa000, 0x0ccd, 0xf333, 0x7fff, 0x8001, 0x0100, 0xff00
  .balign 64
fir_x:
  .set lcg_, 0x2545f491
  .set index_, 0
  .rept FIR_OUT + FIR_TAPS
    .set lcg_, (lcg_ * 1103515245 + 12345) & 0x7fffffff
    .if index_ >= 20 && index_ < 36
      .half 0x8000
    .elseif index_ >= 50 && index_ < 60
      .half 0x7fff
    .else
      .half (lcg_ >> 8) & 0xffff
    .endif
    .set index_, index_ + 1
  .endr
  .balign 64
fir_even:
  .dword 0x5555555555555555, 0x5555555555555555, 0x5555555555555555, 0x5555555555555555
  .text
