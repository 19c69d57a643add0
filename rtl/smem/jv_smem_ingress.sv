// ============================================================================
// jv_smem_ingress.sv : Bank request buffers, packet assembly and queues
// ============================================================================

module jv_smem_ingress
  import jv_pkg::*;
  import jv_smem_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,

    // Request link, receive side
    input  logic                   in_valid_i,
    input  logic                   in_vc_i,
    input  req_pl_t                in_payload_i,
    output logic [N_VC-1:0]        in_credit_o,

    // Bank owner applied now
    input  logic                   owned_i,
    input  logic [PART_W-1:0]      owner_i,

    // Oldest request, from the header queue or straight from the link
    output logic                   cand_valid_o,
    output hdr_t                   cand_hdr_o,
    input  logic                   issue_i,

    // Write data of the oldest request that carries data
    output logic                   wdata_valid_o,
    output wdata_t                 wdata_o,
    input  logic                   wdata_issue_i,

    // Write data of the oldest issued request, freed when it leaves stage X
    output wdata_t                 wdata_exec_o,
    input  logic                   wdata_free_i
);

  localparam int unsigned WDATA_CNT_W = $clog2(WDATA_DEPTH + 1);
  localparam int unsigned WDATA_PTR_W = $clog2(WDATA_DEPTH);

  // Packet boundaries follow from the head's opcode and size, so the head
  // and tail flags of the link are not kept. The bound checker compares them.
  // Ownership is decided as a head comes off the link, so a head that waits
  // in its VC buffer across an owner change keeps the old owner. The bit is
  // meaningless on data flits.
  typedef struct packed {
    logic    owned;
    req_pl_t flit;
  } flit_t;

  // ==========================================================================
  // Per-VC flit buffers
  // ==========================================================================
  // A flit that finds its buffer empty and is taken at once bypasses it.
  // Either way it leaves the buffer in that cycle and returns a credit.
  flit_t               in_flit;
  flit_t [N_VC-1:0]    buf_flit;
  logic  [N_VC-1:0]    buf_valid;
  logic  [N_VC-1:0]    buf_push;
  logic  [N_VC-1:0]    buf_pop;
  logic  [N_VC-1:0]    buf_empty;
  logic  [N_VC-1:0]    avail;
  logic  [N_VC-1:0]    take;
  flit_t [N_VC-1:0]    flit;
  logic  [N_VC-1:0]    credit_q;

  // Only the partition field of an arriving head is used here
  /* verilator lint_off UNUSEDSIGNAL */
  req_head_t in_head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_head       = req_head_t'(in_payload_i.data);
  assign in_flit.owned = owned_i && (in_head.part == owner_i);
  assign in_flit.flit  = in_payload_i;

  for (genvar v = 0; v < N_VC; v++) begin : g_vc
    logic arriving;

    assign arriving     = in_valid_i && (in_vc_i == VC_W'(v));
    assign buf_empty[v] = !buf_valid[v];
    assign avail[v]     = buf_valid[v] || arriving;
    assign flit[v]      = buf_valid[v] ? buf_flit[v] : in_flit;
    assign buf_push[v]  = arriving && !(buf_empty[v] && take[v]);
    assign buf_pop[v]   = buf_valid[v] && take[v];

    // The sender holds a credit for every flit, so the buffer never refuses
    // a push, and its count is read by the bound checker only.
    /* verilator lint_off PINCONNECTEMPTY */
    jv_fifo #(
        .WIDTH($bits(flit_t)),
        .DEPTH(VC_DEPTH)
    ) u_buf (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(buf_push[v]),
        .push_ready_o(),
        .push_data_i (in_flit),
        .pop_valid_o (buf_valid[v]),
        .pop_ready_i (buf_pop[v]),
        .pop_data_o  (buf_flit[v]),
        .count_o     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= take;
    end
  end

  // The credit is not masked with rst_ni, which would put reset on the path
  // through the stop back into issue and the macro enables. A credit left in
  // the first reset cycle reaches a sender that is reset in the same cycle.
  assign in_credit_o = credit_q;

  // ==========================================================================
  // Packet assembly
  // ==========================================================================
  // One packet is taken at a time. The VC of a packet with data flits stays
  // selected until its last data flit, and the other VC goes first next.
  logic                   lock_q;
  logic [VC_W-1:0]        lock_vc_q;
  logic [2:0]             left_q;
  logic [CHUNK_W-1:0]     chunk_q;
  logic                   single_q;
  logic [VC_W-1:0]        prio_q;

  logic [VC_W-1:0]        sel_vc;
  logic                   sel_valid;
  flit_t                  sel_flit;
  // Reserved bits, epoch and the address above the bank are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  req_head_t              head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0]             head_flits;
  logic                   hdr_full;
  logic                   hdr_empty;
  logic                   wdata_full;
  logic                   head_take;
  logic                   data_take;
  hdr_t                   head_hdr;

  always_comb begin
    if (lock_q) begin
      sel_vc = lock_vc_q;
    end else if (avail[prio_q]) begin
      sel_vc = prio_q;
    end else begin
      sel_vc = ~prio_q;
    end
  end

  assign sel_valid  = avail[sel_vc];
  assign sel_flit   = flit[sel_vc];
  assign head       = req_head_t'(sel_flit.flit.data);
  assign head_flits = req_data_flits(head.op, head.size);

  assign head_take  = sel_valid && !lock_q && !hdr_full;
  assign data_take  = sel_valid && lock_q && !wdata_full;

  always_comb begin
    take = '0;
    take[sel_vc] = head_take || data_take;
  end

  assign head_hdr = '{
      op:     head.op,
      size:   head.size,
      row:    head.addr[BANK_ADDR_W-1:WORD_OFS_W],
      offset: head.addr[WORD_OFS_W-1:0],
      src:    head.src,
      tag:    head.tag,
      owned:  sel_flit.owned
  };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lock_q    <= 1'b0;
      lock_vc_q <= '0;
      left_q    <= '0;
      chunk_q   <= '0;
      single_q  <= 1'b0;
      prio_q    <= '0;
    end else if (head_take) begin
      prio_q    <= ~sel_vc;
      lock_q    <= (head_flits != '0);
      lock_vc_q <= sel_vc;
      left_q    <= head_flits;
      single_q  <= (head_flits == 3'd1);
      chunk_q   <= (head_flits == 3'd1) ? head.addr[WORD_OFS_W-1:CHUNK_LSB] : '0;
    end else if (data_take) begin
      left_q  <= left_q - 1'b1;
      chunk_q <= chunk_q + 1'b1;
      if (left_q == 3'd1) begin
        lock_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Header queue
  // ==========================================================================
  // An arriving head goes straight to issue when the queue is empty.
  logic             hdr_push;
  logic             hdr_pop;
  logic             hdr_valid;
  logic             hdr_ready;
  hdr_t             hdr_head;

  assign hdr_full  = !hdr_ready;
  assign hdr_empty = !hdr_valid;
  assign hdr_push  = head_take && !(hdr_empty && issue_i);
  assign hdr_pop   = hdr_valid && issue_i;

  /* verilator lint_off PINCONNECTEMPTY */
  jv_fifo #(
      .WIDTH($bits(hdr_t)),
      .DEPTH(HDR_DEPTH)
  ) u_hdr_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(hdr_push),
      .push_ready_o(hdr_ready),
      .push_data_i (head_hdr),
      .pop_valid_o (hdr_valid),
      .pop_ready_i (hdr_pop),
      .pop_data_o  (hdr_head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cand_valid_o = hdr_valid || head_take;
  assign cand_hdr_o   = hdr_valid ? hdr_head : head_hdr;

  // ==========================================================================
  // Write data queue
  // ==========================================================================
  // Data flits are written into the tail entry in place. The entry becomes
  // visible with the last flit of its packet. It stays in the queue while its
  // request is in stages R and X, so the pipeline does not carry the word.
  wdata_t                  wdata_mem_q [WDATA_DEPTH];
  logic [WDATA_PTR_W-1:0]  wdata_wr_q;
  logic [WDATA_PTR_W-1:0]  wdata_iss_q;
  logic [WDATA_PTR_W-1:0]  wdata_rd_q;
  logic [WDATA_CNT_W-1:0]  wdata_cnt_q;
  logic [WDATA_CNT_W-1:0]  wdata_avail_q;
  logic                    wdata_push;

  assign wdata_full    = (wdata_cnt_q == WDATA_CNT_W'(WDATA_DEPTH));
  assign wdata_push    = data_take && (left_q == 3'd1);
  assign wdata_valid_o = (wdata_avail_q != '0);
  assign wdata_o       = wdata_mem_q[wdata_iss_q];
  assign wdata_exec_o  = wdata_mem_q[wdata_rd_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wdata_wr_q    <= '0;
      wdata_iss_q   <= '0;
      wdata_rd_q    <= '0;
      wdata_cnt_q   <= '0;
      wdata_avail_q <= '0;
    end else begin
      if (wdata_push) begin
        wdata_wr_q <= wdata_wr_q + 1'b1;
      end
      if (wdata_issue_i) begin
        wdata_iss_q <= wdata_iss_q + 1'b1;
      end
      if (wdata_free_i) begin
        wdata_rd_q <= wdata_rd_q + 1'b1;
      end
      wdata_cnt_q   <= wdata_cnt_q + WDATA_CNT_W'(wdata_push) - WDATA_CNT_W'(wdata_free_i);
      wdata_avail_q <= wdata_avail_q + WDATA_CNT_W'(wdata_push) - WDATA_CNT_W'(wdata_issue_i);
    end
  end

  // Entry storage, not reset
  always_ff @(posedge clk_i) begin
    if (data_take) begin
      if (single_q) begin
        wdata_mem_q[wdata_wr_q].mask <= WORD_BYTES'(sel_flit.flit.mask)
                                        << (chunk_q * FLIT_MASK_W);
        wdata_mem_q[wdata_wr_q].data <= {CHUNKS{sel_flit.flit.data}};
      end else begin
        wdata_mem_q[wdata_wr_q].mask[chunk_q*FLIT_MASK_W+:FLIT_MASK_W] <= sel_flit.flit.mask;
        wdata_mem_q[wdata_wr_q].data[chunk_q*FLIT_DATA_W+:FLIT_DATA_W] <= sel_flit.flit.data;
      end
    end
  end

endmodule
