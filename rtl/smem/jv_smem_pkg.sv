// ============================================================================
// jv_smem_pkg.sv : Shared-memory bank internal types
// ============================================================================

package jv_smem_pkg;

  import jv_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam int unsigned WORD_W      = WORD_BYTES * 8;
  localparam int unsigned CHUNKS      = WORD_BYTES / FLIT_MASK_W;
  localparam int unsigned CHUNK_W     = $clog2(CHUNKS);
  localparam int unsigned CHUNK_LSB   = $clog2(FLIT_MASK_W);
  localparam int unsigned SRAM_WORDS  = 256;
  localparam int unsigned SRAM_WIDTH  = 256;
  localparam int unsigned SRAM_AW     = $clog2(SRAM_WORDS);
  localparam int unsigned SRAM_COLS   = WORD_W / SRAM_WIDTH;
  localparam int unsigned SRAM_DEPTH  = BANK_ROWS / SRAM_WORDS;
  localparam int unsigned SRAM_SEL_W  = $clog2(SRAM_DEPTH);

  // ==========================================================================
  // Queue depths
  // ==========================================================================
  localparam int unsigned HDR_DEPTH   = 16;
  localparam int unsigned WDATA_DEPTH = 4;
  localparam int unsigned RSP_DEPTH   = 4;

  // ==========================================================================
  // Queue entries
  // ==========================================================================
  // Request header as kept in the input queue, with the ownership decided
  // when its head arrived
  typedef struct packed {
    op_e                    op;
    size_e                  size;
    logic [BANK_ROW_W-1:0]  row;
    logic [WORD_OFS_W-1:0]  offset;
    dest_t                  src;
    logic [TAG_W-1:0]       tag;
    logic                   owned;
  } hdr_t;

  // Write data of one request, placed at its position in the 64-byte word
  typedef struct packed {
    logic [WORD_BYTES-1:0] mask;
    logic [WORD_W-1:0]     data;
  } wdata_t;

  // Response waiting for the response port. A narrow response keeps its
  // flit data in the low 128 bits.
  typedef struct packed {
    dest_t                 dst;
    logic [TAG_W-1:0]      tag;
    status_e               status;
    logic                  wide;
    logic [WORD_W-1:0]     data;
  } rsp_t;

  // Byte mask of a naturally aligned access of 1 to 64 bytes
  function automatic logic [WORD_BYTES-1:0] size_mask(size_e size,
                                                      logic [WORD_OFS_W-1:0] offset);
    logic [WORD_BYTES-1:0]   ones;
    logic [WORD_OFS_W-1:0]   aligned;
    ones    = (size >= SZ_64) ? '1 : ((WORD_BYTES'(1) << (1 << size)) - 1'b1);
    aligned = offset & ~WORD_OFS_W'((1 << size) - 1);
    return ones << aligned;
  endfunction

endpackage
