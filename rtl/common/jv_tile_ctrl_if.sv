// ============================================================================
// jv_tile_ctrl_if.sv : Partition controller sideband to one tile
// ============================================================================

interface jv_tile_ctrl_if;

  // Controller to tile (network interface end)
  jv_pkg::tile_cfg_t                 cfg;
  logic                              quiesce;
  logic                              halt;
  logic                              start;
  logic [jv_pkg::XLEN-1:0]           start_pc;

  // Tile to controller
  jv_pkg::epoch_t                    ack_epoch;
  logic                              quiesced;
  logic                              stopped;

  // Controller to node (tile domain power, clock and reset)
  logic                              clk_en;
  logic                              iso;
  logic                              rst;

  modport ctrl(output cfg, output quiesce, output halt, output start, output start_pc,
               input ack_epoch, input quiesced, input stopped,
               output clk_en, output iso, output rst);

  modport tile(input cfg, input quiesce, input halt, input start, input start_pc,
               output ack_epoch, output quiesced, output stopped);

  modport node(input cfg, input quiesce, input halt, input start, input start_pc,
               output ack_epoch, output quiesced, output stopped,
               input clk_en, input iso, input rst);

  modport mon(input cfg, input quiesce, input halt, input start, input start_pc,
              input ack_epoch, input quiesced, input stopped,
              input clk_en, input iso, input rst);

endinterface
