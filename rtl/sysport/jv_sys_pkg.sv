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

  // DMA
  localparam int unsigned N_DMA = 4;
  localparam int unsigned DMA_CHAN_W = 2;
  localparam int unsigned DMA_ID_BASE = 12;
  localparam int unsigned DMA_BURST_WORDS = 8;
  localparam int unsigned N_DMA_SLOTS = 4;
  localparam int unsigned DMA_SLOT_W = 2;
  localparam int unsigned DMA_WORDS_W = 16;
  localparam int unsigned DRAM_WORD_W = 32 - WORD_OFS_W;
  localparam int unsigned SMEM_WORD_W = 15;
  localparam int unsigned PAGE_W = LINE_W - 6;
  localparam int unsigned MAX_OUTSTANDING = 16;
  localparam int unsigned N_WAIT = 4;
  localparam int unsigned OUT_COUNT_W = 5;
  localparam logic [2:0] DMA_CAUSE_NONE = 3'd0;
  localparam logic [2:0] DMA_CAUSE_BOUNDS = 3'd1;
  localparam logic [2:0] DMA_CAUSE_AXI = 3'd2;
  localparam logic [2:0] DMA_CAUSE_BANK = 3'd3;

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

  // One DMA burst as handed to the mover
  typedef struct packed {
    logic [DMA_CHAN_W-1:0]            chan;
    logic                             to_dram;
    logic [PART_W-1:0]                part;
    logic [AXI_AW-1:0]                addr;
    logic [DRAM_WORD_W-1:0]           dram_word;
    logic [SMEM_WORD_W-1:0]           shared_word;
    logic [3:0]                       words;
    logic [2:0]                       bank_log2;
    logic [MAX_NODES-1:0][BANK_W-1:0] bank_list;
  } dma_step_t;

  // Lines of one DMA burst, which never leaves its 4 KiB page
  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic [5:0]        first;
    logic [5:0]        last;
  } span_t;

  typedef struct packed {
    logic [DMA_CHAN_W-1:0] chan;
    logic [2:0]            cause;
    logic [31:0]           err_addr;
  } dma_result_t;

  function automatic logic span_overlap(span_t a, span_t b);
    return (a.page == b.page) && (a.first <= b.last) && (b.first <= a.last);
  endfunction

  function automatic span_t line_span(logic [LINE_W-1:0] line);
    span_t span;
    span.page  = line[LINE_W-1:6];
    span.first = line[5:0];
    span.last  = line[5:0];
    return span;
  endfunction

  // Order conditions a tile request must wait for, from the outstanding
  // table slots of its line and the DMA claims. A read waits for writes and
  // claims toward DRAM, a write for everything.
  function automatic logic order_wait_match(
      logic [LINE_W-1:0] line, logic write, logic [N_RD_SLOTS-1:0] rd_match,
      logic [N_WR_SLOTS-1:0] wr_match, logic [N_DMA_SLOTS-1:0] slot_rd_claim,
      logic [N_DMA_SLOTS-1:0] slot_wr_claim, span_t [N_DMA_SLOTS-1:0] slot_span,
      logic [N_DMA-1:0] chan_claim, logic [N_DMA-1:0] chan_to_dram,
      logic [N_DMA-1:0][LINE_W-1:0] chan_first, logic [N_DMA-1:0][LINE_W-1:0] chan_last);
    logic rd_hit;
    logic wr_hit;
    rd_hit = |rd_match;
    wr_hit = |wr_match;
    for (int unsigned s = 0; s < N_DMA_SLOTS; s++) begin
      if (span_overlap(slot_span[s], line_span(line))) begin
        rd_hit |= slot_rd_claim[s];
        wr_hit |= slot_wr_claim[s];
      end
    end
    for (int unsigned c = 0; c < N_DMA; c++) begin
      if (chan_claim[c] && (chan_first[c] <= line) && (line <= chan_last[c])) begin
        rd_hit |= !chan_to_dram[c];
        wr_hit |= chan_to_dram[c];
      end
    end
    return wr_hit || (write && rd_hit);
  endfunction

  // The same conditions with the table lines compared here
  function automatic logic order_wait(
      logic [LINE_W-1:0] line, logic write, logic [N_RD_SLOTS-1:0] rd_out,
      logic [N_RD_SLOTS-1:0][LINE_W-1:0] rd_line, logic [N_WR_SLOTS-1:0] wr_out,
      logic [N_WR_SLOTS-1:0][LINE_W-1:0] wr_line, logic [N_DMA_SLOTS-1:0] slot_rd_claim,
      logic [N_DMA_SLOTS-1:0] slot_wr_claim, span_t [N_DMA_SLOTS-1:0] slot_span,
      logic [N_DMA-1:0] chan_claim, logic [N_DMA-1:0] chan_to_dram,
      logic [N_DMA-1:0][LINE_W-1:0] chan_first, logic [N_DMA-1:0][LINE_W-1:0] chan_last);
    logic [N_RD_SLOTS-1:0] rd_match;
    logic [N_WR_SLOTS-1:0] wr_match;
    for (int unsigned i = 0; i < N_RD_SLOTS; i++) begin
      rd_match[i] = rd_out[i] && (rd_line[i] == line);
    end
    for (int unsigned i = 0; i < N_WR_SLOTS; i++) begin
      wr_match[i] = wr_out[i] && (wr_line[i] == line);
    end
    return order_wait_match(
        line,
        write,
        rd_match,
        wr_match,
        slot_rd_claim,
        slot_wr_claim,
        slot_span,
        chan_claim,
        chan_to_dram,
        chan_first,
        chan_last
    );
  endfunction

endpackage
