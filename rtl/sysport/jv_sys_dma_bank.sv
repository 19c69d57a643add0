// ============================================================================
// jv_sys_dma_bank.sv : DMA burst buffer, bank packets and W data
// ============================================================================

module jv_sys_dma_bank (
    input logic clk_i,
    input logic rst_ni,

    input jv_pkg::epoch_t epoch_i,

    // Slot view from the mover
    input  jv_sys_pkg::dma_step_t [jv_sys_pkg::N_DMA_SLOTS-1:0]      step_i,
    input  logic                  [jv_sys_pkg::N_DMA_SLOTS-1:0]      tx_req_i,
    input  logic                  [jv_sys_pkg::N_DMA_SLOTS-1:0][3:0] sent_i,
    output logic                  [jv_sys_pkg::N_DMA_SLOTS-1:0]      sent_word_o,
    output logic                  [jv_sys_pkg::N_DMA_SLOTS-1:0]      tx_open_o,

    // Bank responses as they are taken
    output logic                              rsp_take_o,
    output logic                              rsp_end_o,
    output logic                              rsp_ok_o,
    output logic [jv_sys_pkg::DMA_SLOT_W-1:0] rsp_slot_o,
    output logic [                       2:0] rsp_word_o,

    // R beats into the buffer
    input logic [jv_sys_pkg::N_DMA_SLOTS-1:0]      r_hit_i,
    input logic [jv_sys_pkg::N_DMA_SLOTS-1:0][3:0] r_beat_i,
    input logic [         jv_pkg::AXI_DW-1:0]      r_data_i,

    // W beats out of the buffer
    input  logic                              w_busy_i,
    input  logic [jv_sys_pkg::DMA_SLOT_W-1:0] w_slot_i,
    output logic                              axi_wvalid_o,
    input  logic                              axi_wready_i,
    output logic [        jv_pkg::AXI_DW-1:0] axi_wdata_o,
    output logic                              axi_wlast_o,
    output logic                              w_done_o,

    // Request network toward the banks
    jv_link_if.tx req_out,
    jv_link_if.rx rsp_in
);

  import jv_pkg::*;
  import jv_sys_pkg::*;

  // verilog_format: off
  localparam int unsigned CRED_W     = $clog2(VC_DEPTH + 1);
  localparam int unsigned N_SLOT     = N_DMA_SLOTS;
  localparam int unsigned ROWS       = N_SLOT * DMA_BURST_WORDS * 2;
  localparam int unsigned ROW_AW     = $clog2(ROWS);
  localparam int unsigned FIFO_CNT_W = $clog2(VC_DEPTH + 1);
  // verilog_format: on

  typedef logic [DMA_SLOT_W-1:0] slot_t;

  // A buffer row is one AXI beat, half of a 64-byte word
  function automatic logic [ROW_AW-1:0] row_of(slot_t slot, logic [2:0] word, logic half);
    return {slot, word, half};
  endfunction

  // ==========================================================================
  // Buffer port
  // ==========================================================================
  // One access per cycle. An R beat always wins, because rready stays high.
  // Bank responses come next, then bank write data, then W beats.
  logic              r_beat;
  logic [ROW_AW-1:0] r_beat_row;
  logic              r_write_q;
  logic [ROW_AW-1:0] r_row_q;
  logic [BEAT_W-1:0] r_data_q;
  logic              rsp_write;
  logic [ROW_AW-1:0] rsp_row;
  logic [BEAT_W-1:0] rsp_row_data;
  logic              tx_read;
  logic [ROW_AW-1:0] tx_row;
  logic              w_read;
  logic [ROW_AW-1:0] w_row;

  logic              ram_en;
  logic              ram_we;
  logic [ROW_AW-1:0] ram_addr;
  logic [BEAT_W-1:0] ram_wdata;
  logic [BEAT_W-1:0] ram_rdata;

  always_comb begin
    r_beat     = 1'b0;
    r_beat_row = '0;
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      if (r_hit_i[s]) begin
        r_beat     = 1'b1;
        r_beat_row = row_of(slot_t'(s), r_beat_i[s][3:1], r_beat_i[s][0]);
      end
    end
  end

  // An R beat is registered and written one cycle later, because rdata
  // arrives late in the cycle. Its row was reserved with the burst, and a
  // read of the row can only follow the write, so no bypass is needed.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_write_q <= 1'b0;
      r_row_q   <= '0;
    end else begin
      r_write_q <= r_beat;
      r_row_q   <= r_beat_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_beat) begin
      r_data_q <= r_data_i;
    end
  end

  always_comb begin
    ram_en    = r_write_q || rsp_write || tx_read || w_read;
    ram_we    = r_write_q || rsp_write;
    ram_addr  = w_row;
    ram_wdata = r_data_q;
    if (r_write_q) begin
      ram_addr = r_row_q;
    end else if (rsp_write) begin
      ram_addr  = rsp_row;
      ram_wdata = rsp_row_data;
    end else if (tx_read) begin
      ram_addr = tx_row;
    end
  end

  jv_sram_sp #(
      .WORDS(ROWS),
      .WIDTH(BEAT_W)
  ) u_buf (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Bank packets
  // ==========================================================================
  // A packet holds the link from head to tail, and slots take turns at
  // packet boundaries. Tag {slot, word} is free again once answered. A data
  // flit reads its buffer row when it is sent and takes the row from the
  // RAM output one cycle later, in place of the output register.
  logic  [N_SLOT-1:0] tx_grant;
  slot_t              tx_pick;
  logic               tx_pick_valid;
  logic               tx_open_q;
  slot_t              tx_slot_q;
  logic  [       2:0] flit_q;
  logic  [CRED_W-1:0] credit_q;
  slot_t              tx_slot;
  logic               send;
  logic               send_head;
  logic               send_tail;
  logic  [       2:0] tx_word;
  logic  [       1:0] chunk;

  jv_rr_arb #(
      .N(N_SLOT)
  ) u_tx_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (tx_req_i),
      .advance_i    (send_head),
      .grant_o      (tx_grant),
      .grant_idx_o  (tx_pick),
      .grant_valid_o(tx_pick_valid)
  );

  assign tx_slot = tx_open_q ? tx_slot_q : tx_pick;
  assign tx_word = sent_i[tx_slot][2:0];
  assign chunk = 2'(flit_q - 3'd1);
  assign tx_row = row_of(tx_slot, tx_word, chunk[1]);
  assign send      = rst_ni && (credit_q != '0)
                     && (tx_open_q ? (!r_write_q && !rsp_write) : tx_pick_valid);
  assign tx_read = send && tx_open_q;
  assign send_head = send && !tx_open_q;
  assign send_tail = send && (step_i[tx_slot].to_dram || flit_q == 3'(PKT_DATA));

  always_comb begin
    for (int unsigned s = 0; s < N_SLOT; s++) begin
      sent_word_o[s] = send_tail && (tx_slot == slot_t'(s));
      tx_open_o[s]   = tx_open_q && (tx_slot_q == slot_t'(s));
    end
  end

  logic      [SMEM_WORD_W-1:0] shared_word;
  logic      [ BANK_ROW_W-1:0] bank_row;
  logic      [            3:0] bank_sel;
  dest_t                       bank_dst;
  req_head_t                   head;

  assign shared_word = step_i[tx_slot].shared_word + SMEM_WORD_W'(tx_word);
  assign bank_sel    = shared_word[3:0] & 4'((5'd1 << step_i[tx_slot].bank_log2) - 5'd1);
  assign bank_row    = BANK_ROW_W'(shared_word >> step_i[tx_slot].bank_log2);
  assign bank_dst    = '{node: step_i[tx_slot].bank_list[bank_sel], ep: EP_BANK};

  always_comb begin
    head       = '0;
    head.epoch = epoch_i;
    head.part  = step_i[tx_slot].part;
    head.tag   = {tx_slot, tx_word};
    head.src   = '{node: '0, ep: EP_SYS};
    head.addr  = NET_ADDR_W'({bank_row, 6'd0});
    head.size  = SZ_64;
    head.op    = step_i[tx_slot].to_dram ? OP_READ : OP_WRITE;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_open_q <= 1'b0;
      tx_slot_q <= '0;
      flit_q    <= '0;
      credit_q  <= CRED_W'(VC_DEPTH);
    end else begin
      credit_q <= credit_q + CRED_W'(req_out.credit[0]) - CRED_W'(send);
      if (send) begin
        if (send_tail) begin
          tx_open_q <= 1'b0;
          flit_q    <= '0;
        end else begin
          tx_open_q <= 1'b1;
          tx_slot_q <= tx_slot;
          flit_q    <= flit_q + 3'd1;
        end
      end
    end
  end

  logic                      out_valid_q;
  logic                      out_head_q;
  logic                      out_tail_q;
  logic                      out_half_q;
  dest_t                     out_dst_q;
  logic    [FLIT_DATA_W-1:0] out_head_data_q;
  req_pl_t                   out_flit;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_head_q      <= !tx_open_q;
      out_tail_q      <= send_tail;
      out_half_q      <= chunk[0];
      out_dst_q       <= bank_dst;
      out_head_data_q <= head;
    end
  end

  always_comb begin
    out_flit = '0;
    if (out_head_q) begin
      out_flit.data = out_head_data_q;
    end else begin
      out_flit.mask = '1;
      out_flit.data = ram_rdata[out_half_q*FLIT_DATA_W+:FLIT_DATA_W];
    end
  end

  assign req_out.valid   = rst_ni && out_valid_q;
  assign req_out.vc      = 1'b0;
  assign req_out.head    = out_head_q;
  assign req_out.tail    = out_tail_q;
  assign req_out.dst     = out_dst_q;
  assign req_out.payload = out_flit;

  // ==========================================================================
  // Bank responses
  // ==========================================================================
  // Flits wait in one buffer per VC and their credit returns when they are
  // taken. An even data beat waits in a staging register for its odd partner,
  // the next flit on the same VC, so each pair fills one buffer row.
  logic    [N_VC-1:0]                  fifo_push;
  logic    [N_VC-1:0]                  fifo_valid;
  logic    [N_VC-1:0]                  fifo_pop;
  rsp_pl_t [N_VC-1:0]                  fifo_flit;
  logic    [N_VC-1:0]                  fifo_tail;
  logic    [N_VC-1:0][FLIT_DATA_W-1:0] stage_data_q;
  logic    [N_VC-1:0]                  rsp_credit_q;

  // Ready and count are not needed, the sender never overruns its credits
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [N_VC-1:0]                  fifo_push_ready;
  logic    [N_VC-1:0][ FIFO_CNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar v = 0; v < N_VC; v++) begin : g_vc
    logic [RSP_PL_W:0] pop_data;

    assign fifo_push[v] = rst_ni && rsp_in.valid && (rsp_in.vc == VC_W'(v));

    jv_fifo #(
        .WIDTH(RSP_PL_W + 1),
        .DEPTH(VC_DEPTH)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(fifo_push[v]),
        .push_ready_o(fifo_push_ready[v]),
        .push_data_i ({rsp_in.tail, RSP_PL_W'(rsp_in.payload)}),
        .pop_valid_o (fifo_valid[v]),
        .pop_ready_i (fifo_pop[v]),
        .pop_data_o  (pop_data),
        .count_o     (fifo_count[v])
    );

    assign fifo_flit[v] = rsp_pl_t'(pop_data[RSP_PL_W-1:0]);
    assign fifo_tail[v] = pop_data[RSP_PL_W];
  end

  logic [N_VC-1:0] keep;
  logic [N_VC-1:0] pair;
  logic [N_VC-1:0] can_take;
  logic            prio_q;
  logic            sel;
  logic            sel_valid;

  always_comb begin
    for (int unsigned v = 0; v < N_VC; v++) begin
      slot_t slot;
      slot        = fifo_flit[v].tag[TAG_W-1:3];
      keep[v]     = step_i[slot].to_dram && (fifo_flit[v].status == ST_OK);
      pair[v]     = keep[v] && fifo_flit[v].beat[0];
      can_take[v] = fifo_valid[v] && (!pair[v] || !r_write_q);
    end
  end

  assign sel_valid = (can_take != '0);
  assign sel       = can_take[1] && (prio_q || !can_take[0]);

  always_comb begin
    fifo_pop = '0;
    if (sel_valid) begin
      fifo_pop[sel] = 1'b1;
    end
  end

  assign rsp_take_o   = sel_valid;
  assign rsp_end_o    = sel_valid && fifo_tail[sel];
  assign rsp_ok_o     = (fifo_flit[sel].status == ST_OK);
  assign rsp_slot_o   = fifo_flit[sel].tag[TAG_W-1:3];
  assign rsp_word_o   = fifo_flit[sel].tag[2:0];
  assign rsp_write    = sel_valid && pair[sel];
  assign rsp_row      = row_of(rsp_slot_o, rsp_word_o, fifo_flit[sel].beat[1]);
  assign rsp_row_data = {fifo_flit[sel].data, stage_data_q[sel]};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prio_q       <= 1'b0;
      rsp_credit_q <= '0;
    end else begin
      rsp_credit_q <= fifo_pop;
      if (sel_valid) begin
        prio_q <= !sel;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid && keep[sel] && !fifo_flit[sel].beat[0]) begin
      stage_data_q[sel] <= fifo_flit[sel].data;
    end
  end

  assign rsp_in.credit = rst_ni ? rsp_credit_q : '0;

  // ==========================================================================
  // W beats
  // ==========================================================================
  // Rows are read ahead into a two-entry queue, so W can take a beat in every
  // cycle the buffer port is free.
  logic [4:0]             w_read_q;
  logic [3:0]             w_beat_q;
  logic                   w_inflight_q;
  logic [1:0]             wq_count_q;
  logic                   wq_wr_q;
  logic                   wq_rd_q;
  logic [1:0][BEAT_W-1:0] wq_data_q;
  logic [4:0]             w_beats;
  logic                   w_take;
  logic                   w_last;

  assign w_beats = {step_i[w_slot_i].words, 1'b0};
  assign w_row = row_of(w_slot_i, w_read_q[3:1], w_read_q[0]);
  assign w_read   = w_busy_i && (w_read_q != w_beats) && !r_write_q && !rsp_write && !tx_read
                    && (2'(wq_count_q) + 2'(w_inflight_q) - 2'(w_take) < 2'd2);

  assign axi_wvalid_o = rst_ni && (wq_count_q != '0);
  assign axi_wdata_o = wq_data_q[wq_rd_q];
  assign w_last = (5'(w_beat_q) == w_beats - 5'd1);
  assign axi_wlast_o = w_last;
  assign w_take = axi_wvalid_o && axi_wready_i;
  assign w_done_o = w_take && w_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_read_q     <= '0;
      w_beat_q     <= '0;
      w_inflight_q <= 1'b0;
      wq_count_q   <= '0;
      wq_wr_q      <= 1'b0;
      wq_rd_q      <= 1'b0;
    end else begin
      w_inflight_q <= w_read;
      if (w_done_o) begin
        w_read_q <= '0;
      end else if (w_read) begin
        w_read_q <= w_read_q + 5'd1;
      end
      if (w_take) begin
        w_beat_q <= w_last ? '0 : w_beat_q + 4'd1;
        wq_rd_q  <= !wq_rd_q;
      end
      if (w_inflight_q) begin
        wq_wr_q <= !wq_wr_q;
      end
      wq_count_q <= wq_count_q + 2'(w_inflight_q) - 2'(w_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_inflight_q) begin
      wq_data_q[wq_wr_q] <= ram_rdata;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bank;
  assign unused_bank = ^{req_out.credit[1], rsp_in.head, rsp_in.dst, tx_grant};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
