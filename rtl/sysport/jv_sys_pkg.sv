// ============================================================================
// jv_sys_pkg.sv : System port internal types
// ============================================================================

package jv_sys_pkg;

  import jv_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned N_RD_SLOTS = 8;
  localparam int unsigned N_WR_SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned PKT_DATA = 4;
  localparam int unsigned LINE_W = DRAM_AW - WORD_OFS_W;
  localparam int unsigned BEAT_W = AXI_DW;
  localparam int unsigned BEAT_STRB = AXI_DW / 8;

  // ==========================================================================
  // Types
  // ==========================================================================
  // One request packet as received: the head and up to four data flits
  typedef struct packed {
    req_head_t                            head;
    logic [PKT_DATA-1:0][FLIT_MASK_W-1:0] mask;
    logic [PKT_DATA-1:0][FLIT_DATA_W-1:0] data;
  } pkt_t;

  // What the response sender needs to address and shape an answer
  typedef struct packed {
    dest_t                 dst;
    logic [TAG_W-1:0]      tag;
    size_e                 size;
    logic [WORD_OFS_W-1:0] offset;
  } rsp_info_t;

endpackage
