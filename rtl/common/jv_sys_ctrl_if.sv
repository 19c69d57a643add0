// ============================================================================
// jv_sys_ctrl_if.sv : Partition controller sideband to the system port
// ============================================================================

interface jv_sys_ctrl_if;

  localparam int unsigned N_DMA = 4;

  // Controller to system port
  jv_pkg::part_cfg_t [jv_pkg::MAX_PARTITIONS-1:0] part;
  jv_pkg::epoch_t                                 epoch;
  logic [N_DMA-1:0]                               dma_hold;

  // System port to controller
  jv_pkg::epoch_t                                 ack_epoch;
  logic [N_DMA-1:0]                               dma_idle;
  logic [N_DMA-1:0][jv_pkg::PART_W-1:0]           dma_part;

  modport ctrl(output part, output epoch, output dma_hold,
               input ack_epoch, input dma_idle, input dma_part);

  modport sys(input part, input epoch, input dma_hold,
              output ack_epoch, output dma_idle, output dma_part);

  modport mon(input part, input epoch, input dma_hold,
              input ack_epoch, input dma_idle, input dma_part);

endinterface
