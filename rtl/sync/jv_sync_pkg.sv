// ============================================================================
// jv_sync_pkg.sv : Synchronization unit types and offsets
// ============================================================================

package jv_sync_pkg;

  import jv_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned N_BARRIERS = 4;
  localparam int unsigned N_MAILBOXES = 4;
  localparam int unsigned MBOX_DEPTH = 8;
  localparam int unsigned IDX_W = 2;
  localparam int unsigned SLOT_W = $clog2(MBOX_DEPTH);
  localparam int unsigned COUNT_W = $clog2(MBOX_DEPTH + 1);
  localparam int unsigned GEN_W = 16;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned RAM_AW = PART_W + IDX_W + SLOT_W;
  localparam int unsigned HOST_MBOX_W = PART_W + IDX_W;

  // ==========================================================================
  // Tile region, offsets from SYNC_BASE
  // ==========================================================================
  localparam logic [15:0] SOFS_BARRIER = 16'h1000;
  localparam logic [15:0] SOFS_MBOX = 16'h2000;
  localparam logic [15:0] SOFS_BELL = 16'h3000;
  localparam logic [2:0] SREG_DATA = 3'd0;
  localparam logic [2:0] SREG_STATUS = 3'd1;

  // ==========================================================================
  // Host registers, offsets from REG_MBOX_BASE
  // ==========================================================================
  localparam logic [11:0] HREG_TX_HI = 12'h000;
  localparam logic [11:0] HREG_RX_HI = 12'h004;
  localparam logic [11:0] HREG_TILE_BELL = 12'h008;
  localparam logic [11:0] HREG_HOST_BELL = 12'h00C;
  localparam logic [11:0] HREG_MBOX = 12'h100;

  // MBOX_STATUS fields
  localparam int unsigned STAT_EMPTY = 0;
  localparam int unsigned STAT_FULL = 1;
  localparam int unsigned STAT_COUNT_LSB = 4;

  // ==========================================================================
  // Operations
  // ==========================================================================
  typedef enum logic [2:0] {
    K_BARRIER = 3'd0,
    K_SEND    = 3'd1,
    K_RECV    = 3'd2,
    K_STATUS  = 3'd3,
    K_BELL_RD = 3'd4,
    K_BELL_WR = 3'd5,
    K_ERROR   = 3'd6
  } kind_e;

  // One request of a tile, complete with its data
  typedef struct packed {
    logic [NODE_W-1:0] tile;
    logic [TAG_W-1:0]  tag;
    kind_e             kind;
    logic [IDX_W-1:0]  index;
    logic [WORD_W-1:0] data;
  } tile_op_t;

  // One mailbox access of the host
  typedef struct packed {
    kind_e             kind;
    logic [PART_W-1:0] part;
    logic [IDX_W-1:0]  index;
    logic [WORD_W-1:0] data;
  } host_op_t;

  // ==========================================================================
  // Pending table
  // ==========================================================================
  typedef enum logic [2:0] {
    E_IDLE   = 3'd0,
    E_PARKED = 3'd1,
    E_REFILL = 3'd2,
    E_RDATA  = 3'd3,
    E_READY  = 3'd4
  } entry_state_e;

  typedef struct packed {
    entry_state_e      state;
    kind_e             kind;
    logic [PART_W-1:0] part;
    logic [IDX_W-1:0]  index;
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0]  tag;
    status_e           status;
  } entry_ctl_t;

  typedef struct packed {
    entry_ctl_t        ctl;
    logic [WORD_W-1:0] data;
  } entry_t;

  function automatic logic [WORD_W-1:0] mbox_status(logic [COUNT_W-1:0] count);
    logic [WORD_W-1:0] value;
    value                          = '0;
    value[STAT_EMPTY]              = (count == '0);
    value[STAT_FULL]               = (count == COUNT_W'(MBOX_DEPTH));
    value[STAT_COUNT_LSB+:COUNT_W] = count;
    return value;
  endfunction

endpackage
