// ============================================================================
// jv_pkg.sv : Julier-VPU shared parameters and types
// ============================================================================

package jv_pkg;

  // ==========================================================================
  // Array limits
  // ==========================================================================
  // Types are sized for the largest build (4x4). The mesh size of a build is
  // set by the MESH_COLS and MESH_ROWS parameters of jv_array.
  localparam int unsigned MAX_COLS       = 4;
  localparam int unsigned MAX_ROWS       = 4;
  localparam int unsigned MAX_NODES      = MAX_COLS * MAX_ROWS;
  localparam int unsigned MAX_PARTITIONS = 8;

  localparam int unsigned NODE_W   = $clog2(MAX_NODES);
  localparam int unsigned COORD_W  = 2;
  localparam int unsigned PART_W   = $clog2(MAX_PARTITIONS);
  localparam int unsigned BANK_W   = $clog2(MAX_NODES);
  localparam int unsigned EPOCH_W  = 8;
  localparam int unsigned XLEN     = 64;

  function automatic int unsigned n_partitions(int unsigned nodes);
    return (nodes > 4) ? 8 : 4;
  endfunction

  // ==========================================================================
  // Tile address map
  // ==========================================================================
  localparam int unsigned PADDR_W = 32;

  localparam logic [PADDR_W-1:0] TCM_BASE  = 32'h0001_0000;
  localparam int unsigned        TCM_BYTES = 64 * 1024;
  localparam logic [PADDR_W-1:0] TREG_BASE = 32'h0200_0000;
  localparam int unsigned        TREG_BYTES = 4 * 1024;
  localparam logic [PADDR_W-1:0] SYNC_BASE = 32'h0300_0000;
  localparam int unsigned        SYNC_BYTES = 64 * 1024;
  localparam logic [PADDR_W-1:0] SMEM_BASE = 32'h1000_0000;
  localparam int unsigned        BANK_BYTES = 128 * 1024;
  localparam logic [PADDR_W-1:0] DRAM_BASE = 32'h8000_0000;

  // Tile registers, offsets from TREG_BASE
  localparam logic [11:0] TREG_MTIME    = 12'h000;
  localparam logic [11:0] TREG_MTIMECMP = 12'h008;
  localparam logic [11:0] TREG_MSIP     = 12'h010;

  // Shared-memory word and bank geometry
  localparam int unsigned WORD_BYTES   = 64;
  localparam int unsigned WORD_OFS_W   = $clog2(WORD_BYTES);
  localparam int unsigned BANK_ROWS    = BANK_BYTES / WORD_BYTES;
  localparam int unsigned BANK_ROW_W   = $clog2(BANK_ROWS);
  localparam int unsigned BANK_ADDR_W  = $clog2(BANK_BYTES);

  // DRAM as seen by the system port
  localparam int unsigned DRAM_AW      = 40;
  localparam int unsigned DRAM_LOG2_W  = 5;

  // ==========================================================================
  // Endpoints and routing
  // ==========================================================================
  typedef enum logic [1:0] {
    EP_TILE = 2'd0,
    EP_BANK = 2'd1,
    EP_SYS  = 2'd2,
    EP_SYNC = 2'd3
  } ep_e;

  typedef struct packed {
    logic [NODE_W-1:0] node;
    ep_e               ep;
  } dest_t;

  localparam int unsigned DEST_W   = $bits(dest_t);
  localparam int unsigned N_VC     = 2;
  localparam int unsigned VC_W     = 1;

  // Flits every link receiver buffers per VC, and so the credits a sender
  // holds per VC after reset. Four covers the credit round trip of a hop.
  localparam int unsigned VC_DEPTH = 4;

  // Request VC. VC 1 carries only DRAM traffic, so an AXI stall at the
  // system port never blocks shared-memory or sync requests on VC 0.
  function automatic logic req_vc(dest_t dst);
    return (dst.ep == EP_SYS);
  endfunction

  // ==========================================================================
  // Request network
  // ==========================================================================
  typedef enum logic [4:0] {
    OP_READ    = 5'd0,
    OP_WRITE   = 5'd1,
    OP_LR      = 5'd2,
    OP_SC      = 5'd3,
    OP_AMOSWAP = 5'd4,
    OP_AMOADD  = 5'd5,
    OP_AMOXOR  = 5'd6,
    OP_AMOAND  = 5'd7,
    OP_AMOOR   = 5'd8,
    OP_AMOMIN  = 5'd9,
    OP_AMOMAX  = 5'd10,
    OP_AMOMINU = 5'd11,
    OP_AMOMAXU = 5'd12
  } op_e;

  // Access size as log2 of the byte count, 1 to 64 bytes
  typedef enum logic [2:0] {
    SZ_1  = 3'd0,
    SZ_2  = 3'd1,
    SZ_4  = 3'd2,
    SZ_8  = 3'd3,
    SZ_16 = 3'd4,
    SZ_32 = 3'd5,
    SZ_64 = 3'd6
  } size_e;

  localparam int unsigned TAG_W = 5;
  localparam int unsigned FLIT_DATA_W = 128;
  localparam int unsigned FLIT_MASK_W = FLIT_DATA_W / 8;
  localparam int unsigned NET_ADDR_W = DRAM_AW;

  // Head flit of every request, carried in the 128-bit data field
  typedef struct packed {
    logic [57:0]           rsvd;
    logic [EPOCH_W-1:0]    epoch;
    logic [PART_W-1:0]     part;
    logic [TAG_W-1:0]      tag;
    dest_t                 src;
    logic [NET_ADDR_W-1:0] addr;
    size_e                 size;
    op_e                   op;
  } req_head_t;

  // Request link payload. The byte mask is meaningful on data flits.
  typedef struct packed {
    logic [FLIT_MASK_W-1:0] mask;
    logic [FLIT_DATA_W-1:0] data;
  } req_pl_t;

  localparam int unsigned REQ_PL_W = $bits(req_pl_t);

  // Number of data flits that follow a request head
  function automatic logic [2:0] req_data_flits(op_e op, size_e size);
    if (op == OP_READ || op == OP_LR) begin
      return 3'd0;
    end
    if (op == OP_WRITE && size > SZ_16) begin
      return 3'd4;
    end
    return 3'd1;
  endfunction

  function automatic logic is_amo(op_e op);
    return op >= OP_AMOSWAP;
  endfunction

  // ==========================================================================
  // Response network
  // ==========================================================================
  typedef enum logic [1:0] {
    ST_OK    = 2'd0,
    ST_ERR   = 2'd1,
    ST_RETRY = 2'd2
  } status_e;

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    status_e                status;
    logic [1:0]             beat;
    logic [FLIT_DATA_W-1:0] data;
  } rsp_pl_t;

  localparam int unsigned RSP_PL_W = $bits(rsp_pl_t);

  // Read data above 16 bytes returns as the four beats of the 64-byte word.
  // Every other response is one flit with its data in its natural byte lanes.
  function automatic logic [2:0] rsp_flits(op_e op, size_e size);
    return (op == OP_READ && size > SZ_16) ? 3'd4 : 3'd1;
  endfunction

  // ==========================================================================
  // Partition configuration
  // ==========================================================================
  typedef logic [EPOCH_W-1:0] epoch_t;

  typedef struct packed {
    logic                          valid;
    logic [PART_W-1:0]             part;
    logic [2:0]                    bank_log2;
    logic [MAX_NODES-1:0][BANK_W-1:0] bank_list;
    logic                          dram_en;
    logic [DRAM_AW-1:0]            dram_base;
    logic [DRAM_LOG2_W-1:0]        dram_log2;
  } part_cfg_t;

  typedef struct packed {
    part_cfg_t part;
    epoch_t    epoch;
  } tile_cfg_t;

  typedef struct packed {
    logic              owned;
    logic [PART_W-1:0] owner;
    epoch_t            epoch;
  } bank_cfg_t;

  // Active table after array reset: partition 0 holds every tile, every
  // bank in node order and a 2 GiB DRAM window at AXI address 0
  localparam logic [DRAM_AW-1:0]     RESET_DRAM_BASE = '0;
  localparam logic [DRAM_LOG2_W-1:0] RESET_DRAM_LOG2 = 5'd31;

  typedef enum logic [1:0] {
    PWR_ON    = 2'd0,
    PWR_CLOCK = 2'd1,
    PWR_POWER = 2'd2
  } pwr_state_e;

  // ==========================================================================
  // Tile-local memory operations (TCM ports)
  // ==========================================================================
  localparam int unsigned TCM_ADDR_W = $clog2(TCM_BYTES);

  typedef enum logic [3:0] {
    TOP_READ    = 4'd0,
    TOP_WRITE   = 4'd1,
    TOP_AMOSWAP = 4'd4,
    TOP_AMOADD  = 4'd5,
    TOP_AMOXOR  = 4'd6,
    TOP_AMOAND  = 4'd7,
    TOP_AMOOR   = 4'd8,
    TOP_AMOMIN  = 4'd9,
    TOP_AMOMAX  = 4'd10,
    TOP_AMOMINU = 4'd11,
    TOP_AMOMAXU = 4'd12
  } tcm_op_e;

  // ==========================================================================
  // Host register bus
  // ==========================================================================
  localparam int unsigned REG_AW = 16;
  localparam int unsigned REG_DW = 32;

  // AXI4-Lite map, byte offsets
  localparam logic [REG_AW-1:0] REG_ID         = 16'h0000;
  localparam logic [REG_AW-1:0] REG_CONFIG     = 16'h0004;
  localparam logic [REG_AW-1:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [REG_AW-1:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [REG_AW-1:0] REG_TILE_BASE  = 16'h1000;
  localparam logic [REG_AW-1:0] REG_PART_BASE  = 16'h2000;
  localparam logic [REG_AW-1:0] REG_DMA_BASE   = 16'h3000;
  localparam logic [REG_AW-1:0] REG_MBOX_BASE  = 16'h4000;

  localparam logic [31:0] JV_ID_VALUE = 32'h4A56_0100;

  // Per-tile block at REG_TILE_BASE + tile * TILE_REG_STRIDE
  localparam int unsigned         TILE_REG_STRIDE = 32;
  localparam logic [4:0]          TREG_START_LO   = 5'h00;
  localparam logic [4:0]          TREG_START_HI   = 5'h04;
  localparam logic [4:0]          TREG_CTRL       = 5'h08;
  localparam logic [4:0]          TREG_STATUS     = 5'h0C;

  // TREG_CTRL write-one actions
  localparam int unsigned TCTRL_START  = 0;
  localparam int unsigned TCTRL_HALT   = 1;
  localparam int unsigned TCTRL_RESUME = 2;

  // TREG_STATUS bits
  localparam int unsigned TSTAT_HALTED   = 0;
  localparam int unsigned TSTAT_QUIESCED = 1;
  localparam int unsigned TSTAT_RESET    = 2;
  localparam int unsigned TSTAT_PWR_LSB  = 4;

  // Partition registers: blocks per partition at REG_PART_BASE
  localparam int unsigned         PART_REG_STRIDE   = 64;
  localparam logic [5:0]          PREG_CTRL         = 6'h00;
  localparam logic [5:0]          PREG_MEMBERS      = 6'h04;
  localparam logic [5:0]          PREG_BANKS0       = 6'h08;
  localparam logic [5:0]          PREG_BANKS1       = 6'h0C;
  localparam logic [5:0]          PREG_DRAM_LO      = 6'h10;
  localparam logic [5:0]          PREG_DRAM_HI      = 6'h14;
  localparam logic [REG_AW-1:0]   REG_TILE_CFG      = 16'h2400;
  localparam logic [REG_AW-1:0]   REG_COMMIT        = 16'h2800;
  localparam logic [REG_AW-1:0]   REG_PART_STATUS   = 16'h2804;
  localparam logic [REG_AW-1:0]   REG_DRAIN_TIMEOUT = 16'h2808;
  localparam logic [REG_AW-1:0]   REG_PWR_TIMEOUT   = 16'h280C;
  localparam logic [REG_AW-1:0]   REG_SHADOW_LOAD   = 16'h2810;
  localparam logic [REG_AW-1:0]   REG_ABORT         = 16'h2814;

  // Commit results in PART_STATUS
  typedef enum logic [2:0] {
    PRES_OK            = 3'd0,
    PRES_INVALID       = 3'd1,
    PRES_BUSY          = 3'd2,
    PRES_DRAIN_TIMEOUT = 3'd3,
    PRES_PWR_TIMEOUT   = 3'd4,
    PRES_GATE_TIMEOUT  = 3'd5,
    PRES_ABORTED       = 3'd6
  } part_result_e;

  // Interrupt status bits
  localparam int unsigned IRQ_PART_DONE = 0;
  localparam int unsigned IRQ_PART_ERR  = 1;
  localparam int unsigned IRQ_DMA       = 2;
  localparam int unsigned IRQ_MBOX      = 3;

  // ==========================================================================
  // AXI4 manager
  // ==========================================================================
  localparam int unsigned AXI_ID_W   = 4;
  localparam int unsigned AXI_DW     = 256;
  localparam int unsigned AXI_AW     = DRAM_AW;
  localparam int unsigned AXIL_AW    = REG_AW;
  localparam int unsigned AXIL_DW    = REG_DW;

  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_e;

  // ==========================================================================
  // Mesh geometry helpers
  // ==========================================================================
  function automatic logic [NODE_W-1:0] node_id(int unsigned x, int unsigned y, int unsigned cols);
    return NODE_W'(y * cols + x);
  endfunction

endpackage
