# ============================================================================
# vec_seg_index_e16_e32.S : Indexed segments at SEW 16 and 32, scalar reference
# ============================================================================
# spike-harts: 0
# march: zve64x

#define SEG_SEW_LOW   16
#define SEG_SEW_HIGH  32
#define SEG_SEED      0x5eed0216

#include "vec_seg_index.h"
