// ============================================================================
// jv_core_icache.sv : Two-way 16 KiB instruction cache with refill
// ============================================================================

module jv_core_icache
  import jv_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,

    // F0: tag read for the next F1 address
    input  logic [31:0] f0_addr_i,

    // F1: lookup and macro read
    input  logic [31:0] f1_addr_i,
    input  logic        f1_read_i,
    output logic [1:0]  f1_hit_way_o,
    output logic        sram_busy_o,

    // F2: way select, recheck, miss handling
    input  logic [31:0] f2_addr_i,
    input  logic [1:0]  f2_hit_way_i,
    output logic [31:0] f2_instr_o,
    output logic        f2_filled_o,
    output logic        f2_error_o,
    input  logic        f2_hit_use_i,
    input  logic        f2_error_use_i,
    input  logic        refill_start_i,
    input  logic        write_allow_i,
    output logic        refill_busy_o,

    // Invalidation
    input  logic        flush_all_i,
    input  logic        inval_req_i,
    output logic        inval_ack_o,

    // Refill port
    jv_mem_if.requester imem
);

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam int unsigned WAYS     = 2;
  localparam int unsigned SETS     = 128;
  localparam int unsigned SET_W    = 7;
  localparam int unsigned CACHE_TAG_W    = 19;
  localparam int unsigned WORDS    = 256;
  localparam int unsigned LINE_W   = 256;
  localparam int unsigned RAM_AW   = 8;
  localparam int unsigned ROW_W    = 64;

  // Address helpers take the whole address and use a field of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] set_of(logic [31:0] addr);
    return addr[12:6];
  endfunction

  function automatic logic [CACHE_TAG_W-1:0] tag_of(logic [31:0] addr);
    return addr[31:13];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Valid bits and replacement state
  // ==========================================================================
  // Kept in flops, so a flush clears them in one cycle
  logic [SETS-1:0]  valid_q [WAYS];
  logic [SETS-1:0]  lru_q;

  // ==========================================================================
  // Refill sequencer
  // ==========================================================================
  typedef enum logic [1:0] {
    RF_IDLE  = 2'd0,
    RF_REQ   = 2'd1,
    RF_RSP   = 2'd2,
    RF_WRITE = 2'd3
  } refill_state_e;

  refill_state_e      state_q;
  logic [31:6]        line_q;
  logic               way_q;
  logic               poison_q;
  logic               failed_q;
  logic [127:0]       beat_q;
  logic [127:0]       beat_hi_q;
  logic               pending_q;
  logic               half_q;
  logic               error_valid_q;
  logic [31:6]        error_line_q;
  logic               inval_ack_q;
  logic               filled_q;
  logic [31:6]        filled_line_q;

  logic               victim;
  logic               rsp_fire;
  logic               odd_beat;
  logic               sram_write;
  logic               fill_done;
  logic               flush_now;

  assign victim = !valid_q[0][set_of(f2_addr_i)] ? 1'b0 :
                  !valid_q[1][set_of(f2_addr_i)] ? 1'b1 : lru_q[set_of(f2_addr_i)];

  // Two beats make one macro word. The pair waits in flops until the macro
  // port is free, so the response handshake depends on local state only.
  assign odd_beat       = imem.rsp_beat[0];
  assign imem.rsp_ready = (state_q == RF_RSP) && !pending_q;
  assign rsp_fire       = imem.rsp_valid && imem.rsp_ready;
  assign sram_write     = pending_q && write_allow_i;
  assign fill_done      = (state_q == RF_WRITE) && !pending_q;
  assign flush_now    = flush_all_i || (inval_req_i && !inval_ack_q);

  assign imem.req_valid = (state_q == RF_REQ);
  assign imem.req_op    = OP_READ;
  assign imem.req_size  = SZ_64;
  assign imem.req_addr  = {line_q, 6'd0};
  assign imem.req_wdata = '0;
  assign imem.req_wmask = '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q       <= RF_IDLE;
      line_q        <= '0;
      way_q         <= 1'b0;
      poison_q      <= 1'b0;
      failed_q      <= 1'b0;
      error_valid_q <= 1'b0;
      error_line_q  <= '0;
      inval_ack_q   <= 1'b0;
      filled_q      <= 1'b0;
      filled_line_q <= '0;
      pending_q     <= 1'b0;
      half_q        <= 1'b0;
    end else begin
      // The line just written, for an F2 miss looked up before it was valid
      filled_q      <= fill_done && !failed_q && !poison_q && !flush_now;
      filled_line_q <= line_q;
      unique case (state_q)
        RF_IDLE: begin
          if (refill_start_i) begin
            state_q       <= RF_REQ;
            line_q        <= f2_addr_i[31:6];
            way_q         <= victim;
            poison_q      <= 1'b0;
            failed_q      <= 1'b0;
            error_valid_q <= 1'b0;
          end
        end
        RF_REQ: begin
          if (imem.req_ready) begin
            state_q <= RF_RSP;
          end
        end
        RF_RSP: begin
          if (rsp_fire && imem.rsp_status != ST_OK) begin
            failed_q <= 1'b1;
          end
          if (rsp_fire && imem.rsp_last) begin
            state_q <= RF_WRITE;
          end
        end
        default: begin
          if (fill_done) begin
            state_q <= RF_IDLE;
            if (failed_q) begin
              error_valid_q <= !poison_q && !flush_now;
              error_line_q  <= line_q;
            end
          end
        end
      endcase

      if (rsp_fire && odd_beat && imem.rsp_status == ST_OK) begin
        pending_q <= 1'b1;
        half_q    <= imem.rsp_beat[1];
      end else if (sram_write) begin
        pending_q <= 1'b0;
      end
      if (f2_error_use_i || flush_now) begin
        error_valid_q <= 1'b0;
      end
      if (flush_now && state_q != RF_IDLE) begin
        poison_q <= 1'b1;
      end

      // Four-phase invalidate handshake
      if (inval_req_i && !inval_ack_q) begin
        inval_ack_q <= 1'b1;
      end else if (!inval_req_i) begin
        inval_ack_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_fire && !odd_beat) begin
      beat_q <= imem.rsp_data;
    end
    if (rsp_fire && odd_beat) begin
      beat_hi_q <= imem.rsp_data;
    end
  end

  // Valid, tag and replacement updates
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int w = 0; w < WAYS; w++) begin
        valid_q[w] <= '0;
      end
      lru_q <= '0;
    end else begin
      if (f2_hit_use_i) begin
        lru_q[set_of(f2_addr_i)] <= !f2_hit_way_i[1];
      end
      if (refill_start_i && state_q == RF_IDLE) begin
        valid_q[victim][set_of(f2_addr_i)] <= 1'b0;
      end
      if (fill_done && !failed_q && !poison_q && !flush_now) begin
        valid_q[way_q][line_q[12:6]] <= 1'b1;
        lru_q[line_q[12:6]]          <= !way_q;
      end
      if (flush_now) begin
        for (int w = 0; w < WAYS; w++) begin
          valid_q[w] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Tag RAM
  // ==========================================================================
  // The tags of both ways share one RAM row per set. The row of the next F1
  // address is read in the cycle before, so F1 compares against the RAM
  // output.
  typedef struct packed {
    logic [ROW_W-WAYS*CACHE_TAG_W-1:0] pad;
    logic [WAYS-1:0][CACHE_TAG_W-1:0]  tag;
  } tag_row_t;

  tag_row_t          tag_row;
  logic              tag_ok_q;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      f1_hit_way_o[w] = valid_q[w][set_of(f1_addr_i)] &&
                        (tag_row.tag[w] == tag_of(f1_addr_i));
    end
  end

  // The macro has no write mask, so a fill writes the whole row. The row of
  // the line is read once in the first request cycle and kept, because only
  // the refill in flight writes tags. Each read or write for the refill takes
  // the port for one cycle, and F1 waits for the row of its own address.
  logic              row_read_q;
  logic              row_capture_q;
  tag_row_t          fill_row_q;
  logic              tag_write;
  logic              tag_port_steal;
  logic [SET_W-1:0]  tag_addr;
  tag_row_t          tag_wdata;

  assign tag_write      = fill_done && !failed_q;
  assign tag_port_steal = tag_write || row_read_q;
  assign tag_addr       = tag_port_steal ? line_q[12:6] : set_of(f0_addr_i);

  always_comb begin
    tag_wdata = fill_row_q;
    tag_wdata.tag[way_q] = line_q[31:13];
  end

  jv_sram_sp #(
      .WORDS(SETS),
      .WIDTH(ROW_W)
  ) u_tag (
      .clk_i  (clk_i),
      .en_i   (1'b1),
      .we_i   (tag_write),
      .addr_i (tag_addr),
      .wdata_i(tag_wdata),
      .rdata_o(tag_row)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_ok_q      <= 1'b0;
      row_read_q    <= 1'b0;
      row_capture_q <= 1'b0;
    end else begin
      tag_ok_q      <= !tag_port_steal;
      row_read_q    <= (state_q == RF_IDLE) && refill_start_i;
      row_capture_q <= row_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_capture_q) begin
      fill_row_q     <= tag_row;
      fill_row_q.pad <= '0;
    end
  end

  assign f2_error_o    = error_valid_q && (error_line_q == f2_addr_i[31:6]);
  assign f2_filled_o   = filled_q && (filled_line_q == f2_addr_i[31:6]);
  assign refill_busy_o = (state_q != RF_IDLE);
  assign inval_ack_o   = inval_ack_q;
  assign sram_busy_o   = sram_write || !tag_ok_q;

  // ==========================================================================
  // Data macros, one per way
  // ==========================================================================
  // A line is two macro words; address bit 5 picks the half.
  logic [WAYS-1:0][LINE_W-1:0] rdata;
  logic [RAM_AW-1:0]           ram_addr;

  assign ram_addr = sram_write ? {line_q[12:6], half_q} : f1_addr_i[12:5];

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic ram_en;
    logic ram_we;

    assign ram_we = sram_write && (way_q == 1'(w));
    assign ram_en = ram_we || (f1_read_i && !sram_write);

    jv_sram_sp #(
        .WORDS(WORDS),
        .WIDTH(LINE_W)
    ) u_data (
        .clk_i  (clk_i),
        .en_i   (ram_en),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i({beat_hi_q, beat_q}),
        .rdata_o(rdata[w])
    );
  end

  // ==========================================================================
  // Way and word select on the macro output
  // ==========================================================================
  // One-hot AND-OR of the sixteen candidate words, selects from flip-flops
  always_comb begin
    f2_instr_o = '0;
    for (int w = 0; w < WAYS; w++) begin
      for (int k = 0; k < 8; k++) begin
        if (f2_hit_way_i[w] && f2_addr_i[4:2] == 3'(k)) begin
          f2_instr_o = f2_instr_o | rdata[w][32*k+:32];
        end
      end
    end
  end

endmodule
