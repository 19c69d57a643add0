// ============================================================================
// jv_ref_dma.sv : Host register map and DMA reference state
// ============================================================================

package jv_ref_dma_pkg;

  // ==========================================================================
  // DMA channel layout
  // ==========================================================================
  localparam int unsigned DMA_CHANNELS    = 4;
  localparam int unsigned DMA_CH_STRIDE   = 'h40;
  localparam logic [15:0] DMA_BASE        = 16'h3000;
  localparam logic [15:0] DMA_IRQ_REG     = 16'h3100;
  localparam logic [5:0]  DREG_CONFIG     = 6'h00;
  localparam logic [5:0]  DREG_DRAM_OFS   = 6'h04;
  localparam logic [5:0]  DREG_SHARED_OFS = 6'h08;
  localparam logic [5:0]  DREG_WORDS      = 6'h0C;
  localparam logic [5:0]  DREG_CTRL       = 6'h10;
  localparam logic [5:0]  DREG_STATUS     = 6'h14;
  localparam logic [5:0]  DREG_ERR_ADDR   = 6'h18;

  localparam int unsigned DMA_WORD_BYTES  = 64;
  localparam longint      DMA_BANK_BYTES  = 128 * 1024;
  localparam int unsigned DMA_BURST_WORDS = 8;
  localparam longint      DMA_PAGE_BYTES  = 4096;

  localparam int          DSTAT_BUSY      = 0;
  localparam int          DSTAT_DONE      = 1;
  localparam int          DSTAT_ERR       = 2;
  localparam int          DSTAT_CAUSE     = 4;
  localparam int          DSTAT_HELD      = 8;

  typedef enum int {
    CAUSE_NONE   = 0,
    CAUSE_BOUNDS = 1,
    CAUSE_AXI    = 2,
    CAUSE_BANK   = 3
  } dma_cause_e;

  typedef enum int {
    ACC_UNMAPPED,
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_W1A,
    ACC_W1S,
    ACC_OTHER
  } access_e;

  typedef struct {
    string       name;
    access_e     access;
    logic [31:0] reset;
    logic [31:0] writable;
    logic [31:0] checked;
  } reg_desc_t;

  function automatic logic [15:0] dma_reg(int channel, logic [5:0] offset);
    return DMA_BASE + 16'(DMA_CH_STRIDE * channel) + 16'(offset);
  endfunction

  // ==========================================================================
  // Transfer rules
  // ==========================================================================
  // Bank and row of a shared window offset, bank_list holding 4-bit entries
  function automatic void shared_location(logic [31:0] offset, logic [63:0] bank_list,
                                          int bank_log2, output int bank, output int row);
    int unsigned word;
    int unsigned n;
    word = int'(offset[20:6]);
    n    = 1 << bank_log2;
    bank = int'(bank_list[4*(word%n)+:4]);
    row  = int'(word / n);
  endfunction

  function automatic bit dma_bounds_ok(bit valid, bit dram_en, int dram_log2, int bank_log2,
                                       logic [31:0] dram_ofs, logic [31:0] shared_ofs,
                                       int unsigned words);
    longint length;
    length = longint'(DMA_WORD_BYTES) * longint'(words);
    if (!valid || !dram_en) return 1'b0;
    if (longint'(dram_ofs) + length > (longint'(1) << dram_log2)) return 1'b0;
    if (longint'(shared_ofs) + length > (longint'(1) << bank_log2) * DMA_BANK_BYTES) return 1'b0;
    return 1'b1;
  endfunction

  // Bursts of up to eight words that never cross a 4 KiB page of the AXI address
  function automatic void dma_bursts(logic [39:0] dram_base, logic [31:0] dram_ofs,
                                     int unsigned words, ref logic [31:0] first[$],
                                     ref int unsigned count[$]);
    longint      offset;
    longint      to_page;
    int unsigned left;
    int unsigned take;
    first.delete();
    count.delete();
    offset = longint'(dram_ofs);
    left   = words;
    while (left > 0) begin
      to_page = (DMA_PAGE_BYTES - ((longint'(dram_base) + offset) % DMA_PAGE_BYTES)) /
          DMA_WORD_BYTES;
      take = (left < DMA_BURST_WORDS) ? left : DMA_BURST_WORDS;
      if (longint'(take) > to_page) take = int'(to_page);
      first.push_back(32'(offset));
      count.push_back(take);
      offset += longint'(take) * DMA_WORD_BYTES;
      left -= take;
    end
  endfunction

  // Window offset of the first burst that touches the AXI range [lo, hi)
  function automatic bit dma_error_burst(logic [39:0] dram_base, logic [31:0] dram_ofs,
                                         int unsigned words, logic [39:0] lo, logic [39:0] hi,
                                         output logic [31:0] err_ofs);
    logic [31:0] first[$];
    int unsigned count[$];
    longint      start;
    longint      stop;
    dma_bursts(dram_base, dram_ofs, words, first, count);
    foreach (first[i]) begin
      start = longint'(dram_base) + longint'(first[i]);
      stop  = start + longint'(count[i]) * DMA_WORD_BYTES;
      if (start < longint'(hi) && stop > longint'(lo)) begin
        err_ofs = first[i];
        return 1'b1;
      end
    end
    err_ofs = '0;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Register map shadow
  // ==========================================================================
  // Holds what every modelled register reads after host accesses alone. The
  // partition range and MBOX_DATA are ACC_OTHER because a host access there
  // has effects this shadow does not follow.
  class jv_ref_regmap;
    int unsigned            cols;
    int unsigned            rows;
    int unsigned            n_tiles;
    int unsigned            n_mbox;
    logic        [31:0]     value       [int unsigned];

    function new(int unsigned cols, int unsigned rows);
      this.cols    = cols;
      this.rows    = rows;
      this.n_tiles = cols * rows;
      this.n_mbox  = 4 * ((n_tiles == 16) ? 8 : 4);
      reset();
    endfunction

    function logic [31:0] config_value();
      return {16'd0, 4'(DMA_CHANNELS), 4'((n_tiles == 16) ? 8 : 4), 4'(rows), 4'(cols)};
    endfunction

    function reg_desc_t describe(logic [15:0] address);
      reg_desc_t   d;
      logic [15:0] offset;
      int unsigned index;
      offset     = {address[15:2], 2'b00};
      d.name     = "unmapped";
      d.access   = ACC_UNMAPPED;
      d.reset    = '0;
      d.writable = '0;
      d.checked  = '1;

      // Identification and interrupts
      case (offset)
        16'h0000: begin
          d = '{"ID", ACC_RO, 32'h4A56_0100, '0, '1};
          return d;
        end
        16'h0004: begin
          d = '{"CONFIG", ACC_RO, config_value(), '0, '1};
          return d;
        end
        16'h0010: begin
          d = '{"IRQ_STATUS", ACC_W1C, '0, 32'hF, 32'hF};
          return d;
        end
        16'h0014: begin
          d = '{"IRQ_ENABLE", ACC_RW, '0, 32'hF, 32'hF};
          return d;
        end
        default: ;
      endcase

      // Tile blocks
      if (offset >= 16'h1000 && offset < 16'h2000) begin
        index = (offset - 16'h1000) / 32;
        if (index >= n_tiles) return d;
        case (offset[4:0])
          5'h00: d = '{$sformatf("TILE_START_LO[%0d]", index), ACC_RW, '0, '1, '1};
          5'h04: d = '{$sformatf("TILE_START_HI[%0d]", index), ACC_RW, '0, '1, '1};
          5'h08: d = '{$sformatf("TILE_CTRL[%0d]", index), ACC_W1A, '0, 32'h7, '1};
          5'h0C: d = '{$sformatf("TILE_STATUS[%0d]", index), ACC_RO, 32'h3, '0, '1};
          default: ;
        endcase
        return d;
      end

      if (offset >= 16'h2000 && offset < 16'h3000) begin
        d = '{"partition", ACC_OTHER, '0, '0, '0};
        return d;
      end

      // DMA channels
      if (offset == DMA_IRQ_REG) begin
        d = '{"DMA_IRQ", ACC_W1C, '0, 32'hF, '1};
        return d;
      end
      if (offset >= DMA_BASE && offset < DMA_BASE + 16'(DMA_CH_STRIDE * DMA_CHANNELS)) begin
        index = (offset - DMA_BASE) / DMA_CH_STRIDE;
        case (6'(offset % DMA_CH_STRIDE))
          DREG_CONFIG:     d = '{$sformatf("DMA_CONFIG[%0d]", index), ACC_RW, '0, 32'h107, 32'h107};
          DREG_DRAM_OFS:   d = '{$sformatf("DMA_DRAM_OFS[%0d]", index), ACC_RW, '0, 32'hFFFF_FFC0, '1};
          DREG_SHARED_OFS: d = '{$sformatf("DMA_SHARED_OFS[%0d]", index), ACC_RW, '0, 32'h001F_FFC0, '1};
          DREG_WORDS:      d = '{$sformatf("DMA_WORDS[%0d]", index), ACC_RW, '0, 32'h0000_FFFF, '1};
          DREG_CTRL:       d = '{$sformatf("DMA_CTRL[%0d]", index), ACC_W1A, '0, 32'h1, '1};
          DREG_STATUS:     d = '{$sformatf("DMA_STATUS[%0d]", index), ACC_RO, '0, '0, '1};
          DREG_ERR_ADDR:   d = '{$sformatf("DMA_ERR_ADDR[%0d]", index), ACC_RO, '0, '0, '1};
          default: ;
        endcase
        return d;
      end

      // Host mailbox access
      case (offset)
        16'h4000: d = '{"MBOX_TX_HI", ACC_RW, '0, '1, '1};
        16'h4004: d = '{"MBOX_RX_HI", ACC_RO, '0, '0, '1};
        16'h4008: d = '{"TILE_DOORBELL", ACC_W1S, '0, 32'((64'd1 << n_tiles) - 1), '1};
        16'h400C: d = '{"HOST_DOORBELL", ACC_W1C, '0, 32'((64'd1 << n_tiles) - 1), '1};
        default: begin
          if (offset >= 16'h4100 && offset < 16'h4100 + 16'(8 * n_mbox)) begin
            index = (offset - 16'h4100) / 8;
            if (offset[2]) d = '{$sformatf("MBOX_STATUS[%0d]", index), ACC_RO, 32'h1, '0, '1};
            else d = '{$sformatf("MBOX_DATA[%0d]", index), ACC_OTHER, '0, '0, '0};
          end
        end
      endcase
      return d;
    endfunction

    function void reset();
      value.delete();
    endfunction

    function logic [31:0] current(logic [15:0] address);
      reg_desc_t   d;
      int unsigned key;
      d   = describe(address);
      key = int'({address[15:2], 2'b00});
      return value.exists(key) ? value[key] : d.reset;
    endfunction

    // Expected answer of a host write, the shadow updated
    function logic [1:0] write(logic [15:0] address, logic [31:0] data, logic [3:0] strb);
      reg_desc_t   d;
      int unsigned key;
      logic [31:0] bytes;
      logic [31:0] old;
      d     = describe(address);
      key   = int'({address[15:2], 2'b00});
      bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      old   = current(address);
      case (d.access)
        ACC_UNMAPPED: return 2'b10;
        ACC_RW:       value[key] = (old & ~(bytes & d.writable)) | (data & bytes & d.writable);
        ACC_W1C:      value[key] = old & ~(data & bytes & d.writable);
        ACC_W1S:      value[key] = old | (data & bytes & d.writable);
        default: ;
      endcase
      return 2'b00;
    endfunction

    function void read(logic [15:0] address, output logic [31:0] data, output logic [1:0] resp);
      reg_desc_t d;
      d = describe(address);
      if (d.access == ACC_UNMAPPED) begin
        data = '0;
        resp = 2'b10;
      end else begin
        data = (d.access == ACC_W1A) ? '0 : current(address);
        resp = 2'b00;
      end
    endfunction
  endclass

endpackage
