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
 * Partition registers
 * ============================================================================
 */
#define JV_PART_STRIDE         0x40u
#define JV_PART_CTRL           0x00u
#define JV_PART_MEMBERS        0x04u
#define JV_PART_BANKS0         0x08u
#define JV_PART_BANKS1         0x0Cu
#define JV_PART_DRAM_LO        0x10u
#define JV_PART_DRAM_HI        0x14u
#define JV_REG_PART(p, reg)    (JV_REG_PART_BASE + (uint32_t)(p) * JV_PART_STRIDE + (reg))

#define JV_REG_TILE_CFG(t)     (0x2400u + 4u * (uint32_t)(t))
#define JV_REG_COMMIT          0x2800u
#define JV_REG_PART_STATUS     0x2804u
#define JV_REG_DRAIN_TIMEOUT   0x2808u
#define JV_REG_PWR_TIMEOUT     0x280Cu
#define JV_REG_SHADOW_LOAD     0x2810u
#define JV_REG_ABORT           0x2814u

/* PART_CTRL fields */
#define JV_PCTRL_VALID         (1u << 0)
#define JV_PCTRL_BANK_LOG2_SHIFT 4u
#define JV_PCTRL_BANK_LOG2_MASK  0x00000070u
#define JV_PCTRL_DRAM_EN       (1u << 8)
#define JV_PCTRL_DRAM_LOG2_SHIFT 16u
#define JV_PCTRL_DRAM_LOG2_MASK  0x001F0000u

/* TILE_CFG fields */
#define JV_TCFG_PWR_SHIFT      0u
#define JV_TCFG_PWR_MASK       0x00000003u
#define JV_TCFG_STAY_HALTED    (1u << 4)
#define JV_TCFG_RESET          (1u << 8)

/* PART_STATUS fields and results */
#define JV_PSTAT_BUSY          (1u << 0)
#define JV_PSTAT_ACK_WAIT      (1u << 1)
#define JV_PSTAT_RESULT_SHIFT  4u
#define JV_PSTAT_RESULT_MASK   0x00000070u
#define JV_PSTAT_EPOCH_SHIFT   8u
#define JV_PSTAT_EPOCH_MASK    0x0000FF00u

#define JV_PRES_OK             0u
#define JV_PRES_INVALID        1u
#define JV_PRES_BUSY           2u
#define JV_PRES_DRAIN_TIMEOUT  3u
#define JV_PRES_PWR_TIMEOUT    4u
#define JV_PRES_GATE_TIMEOUT   5u
#define JV_PRES_ABORTED        6u

/* ============================================================================
 * DMA channel registers, offsets within a channel block
 * ============================================================================
 */
#define JV_DMA_CHANNELS        4u
#define JV_DMA_STRIDE          0x40u
#define JV_DMA_CONFIG          0x00u
#define JV_DMA_DRAM_OFS        0x04u
#define JV_DMA_SHARED_OFS      0x08u
#define JV_DMA_WORDS           0x0Cu
#define JV_DMA_CTRL            0x10u
#define JV_DMA_STATUS          0x14u
#define JV_DMA_ERR_ADDR        0x18u
#define JV_REG_DMA(c, reg)     (JV_REG_DMA_BASE + (uint32_t)(c) * JV_DMA_STRIDE + (reg))
#define JV_REG_DMA_IRQ         0x3100u

/* DMA_CONFIG fields */
#define JV_DMA_PART_MASK       0x00000007u
#define JV_DMA_DIR_TO_DRAM     (1u << 8)

/* DMA_CTRL actions */
#define JV_DMA_CTRL_START      (1u << 0)

/* DMA_STATUS fields */
#define JV_DMA_STATUS_BUSY     (1u << 0)
#define JV_DMA_STATUS_DONE     (1u << 1)
#define JV_DMA_STATUS_ERR      (1u << 2)
#define JV_DMA_CAUSE_SHIFT     4u
#define JV_DMA_CAUSE_MASK      0x00000070u
#define JV_DMA_STATUS_HELD     (1u << 8)

/* DMA_STATUS causes */
#define JV_DMA_CAUSE_NONE      0u
#define JV_DMA_CAUSE_BOUNDS    1u
#define JV_DMA_CAUSE_AXI       2u
#define JV_DMA_CAUSE_BANK      3u

/* DMA limits */
#define JV_DMA_WORD_BYTES      64u
#define JV_DMA_WORDS_MAX       0xFFFFu
#define JV_DMA_AXI_ID(c)       (12u + (uint32_t)(c))

/* ============================================================================
 * Host mailbox registers, offsets from JV_REG_MBOX_BASE
 * ============================================================================
 */
#define JV_MBOX_TX_HI          0x000u
#define JV_MBOX_RX_HI          0x004u
#define JV_MBOX_TILE_DOORBELL  0x008u
#define JV_MBOX_HOST_DOORBELL  0x00Cu
#define JV_MBOX_DATA_BASE      0x100u
#define JV_MBOX_STRIDE         8u
#define JV_MBOX_DATA           0x0u
#define JV_MBOX_STATUS         0x4u
#define JV_MBOX_PER_PART       4u

/* Mailbox m of partition p is host mailbox 4p + m */
#define JV_REG_MBOX(p, m, reg) \
  (JV_REG_MBOX_BASE + JV_MBOX_DATA_BASE + \
   ((uint32_t)(p) * JV_MBOX_PER_PART + (uint32_t)(m)) * JV_MBOX_STRIDE + (reg))

#define JV_MBOX_STATUS_RESET   0x00000001u

/* MBOX_STATUS fields, also in the tile's view of the mailbox */
#define JV_MBOX_EMPTY          (1u << 0)
#define JV_MBOX_FULL           (1u << 1)
#define JV_MBOX_COUNT_SHIFT    4u
#define JV_MBOX_COUNT_MASK     0x000000F0u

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
