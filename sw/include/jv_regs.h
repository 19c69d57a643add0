/* ============================================================================
 * jv_regs.h : Julier-VPU host register map
 * ============================================================================
 */

#ifndef JV_REGS_H
#define JV_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register offsets
 * ============================================================================
 */
#define JV_REG_ID              0x0000u
#define JV_REG_CONFIG          0x0004u
#define JV_REG_IRQ_STATUS      0x0010u
#define JV_REG_IRQ_ENABLE      0x0014u
#define JV_REG_TILE_BASE       0x1000u
#define JV_REG_PART_BASE       0x2000u
#define JV_REG_DMA_BASE        0x3000u
#define JV_REG_MBOX_BASE       0x4000u

/* Per-tile block */
#define JV_TILE_REG_STRIDE     32u
#define JV_TILE_START_LO       0x00u
#define JV_TILE_START_HI       0x04u
#define JV_TILE_CTRL           0x08u
#define JV_TILE_STATUS         0x0Cu

#define JV_REG_TILE(t, reg)    (JV_REG_TILE_BASE + (uint32_t)(t) * JV_TILE_REG_STRIDE + (reg))

/* ============================================================================
 * Reset values
 * ============================================================================
 */
#define JV_ID_VALUE            0x4A560100u
#define JV_CONFIG_4X4          0x00004844u
#define JV_CONFIG_2X2          0x00004422u
#define JV_IRQ_STATUS_RESET    0x00000000u
#define JV_IRQ_ENABLE_RESET    0x00000000u
#define JV_TILE_START_RESET    0x00000000u
#define JV_TILE_STATUS_RESET   0x00000003u

/* ============================================================================
 * CONFIG fields
 * ============================================================================
 */
#define JV_CONFIG_COLS_SHIFT   0u
#define JV_CONFIG_COLS_MASK    0x0000000Fu
#define JV_CONFIG_ROWS_SHIFT   4u
#define JV_CONFIG_ROWS_MASK    0x000000F0u
#define JV_CONFIG_PARTS_SHIFT  8u
#define JV_CONFIG_PARTS_MASK   0x00000F00u
#define JV_CONFIG_DMA_SHIFT    12u
#define JV_CONFIG_DMA_MASK     0x0000F000u

/* ============================================================================
 * IRQ_STATUS and IRQ_ENABLE bits (status is write-one-to-clear)
 * ============================================================================
 */
#define JV_IRQ_PART_DONE       (1u << 0)
#define JV_IRQ_PART_ERR        (1u << 1)
#define JV_IRQ_DMA             (1u << 2)
#define JV_IRQ_MBOX            (1u << 3)

/* ============================================================================
 * TILE_CTRL actions (write one, at most one per write)
 * ============================================================================
 */
#define JV_TCTRL_START         (1u << 0)
#define JV_TCTRL_HALT          (1u << 1)
#define JV_TCTRL_RESUME        (1u << 2)

/* ============================================================================
 * TILE_STATUS fields
 * ============================================================================
 */
#define JV_TSTAT_HALTED        (1u << 0)
#define JV_TSTAT_QUIESCED      (1u << 1)
#define JV_TSTAT_RESET         (1u << 2)
#define JV_TSTAT_PWR_SHIFT     4u
#define JV_TSTAT_PWR_MASK      0x00000030u

#define JV_PWR_ON              0u
#define JV_PWR_CLOCK_GATED     1u
#define JV_PWR_POWER_GATED     2u

/* ============================================================================
 * Tile address map
 * ============================================================================
 */
#define JV_TCM_BASE            0x00010000u
#define JV_TCM_BYTES           0x00010000u
#define JV_TREG_BASE           0x02000000u
#define JV_TREG_MTIME          0x000u
#define JV_TREG_MTIMECMP       0x008u
#define JV_TREG_MSIP           0x010u
#define JV_SYNC_BASE           0x03000000u
#define JV_SYNC_BYTES          0x00010000u
#define JV_SMEM_BASE           0x10000000u
#define JV_BANK_BYTES          0x00020000u
#define JV_DRAM_BASE           0x80000000u

/* Bus-error CSRs */
#define JV_CSR_MBUSERRADDR     0x7C0u
#define JV_CSR_MBUSERRCAUSE    0x7C1u
#define JV_BUSERR_SCALAR_STORE 1u
#define JV_BUSERR_VECTOR_LOAD  2u
#define JV_BUSERR_VECTOR_STORE 3u
#define JV_BUSERR_OVERRUN      (1u << 8)
#define JV_MIP_BUSERR          (1u << 16)

#endif /* JV_REGS_H */
