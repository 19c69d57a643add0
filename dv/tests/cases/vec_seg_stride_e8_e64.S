# ============================================================================
# vec_seg_stride_e8_e64.S : Strided segments at SEW 8 and 64, scalar reference
# ============================================================================
# spike-harts: 0
# march: zve64x

#define SEG_SEW_LOW   8
#define SEG_SEW_HIGH  64
#define SEG_SEED      0x5eed0212

#include "vec_seg_stride.h"
