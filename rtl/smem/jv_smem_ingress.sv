// ============================================================================
// jv_smem_ingress.sv : Bank request buffer, packet assembly and queues
// ============================================================================

module jv_smem_ingress
  import jv_pkg::*;
  import jv_smem_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,

    // Request link, receive side
    input  logic                   in_valid_i,
    input  req_pl_t                in_payload_i,
    output logic [N_VC-1:0]        in_credit_o,

    // Bank owner applied now
    input  logic                   owned_i,
    input  logic [PART_W-1:0]      owner_i,

    // Oldest request, from the header queue or straight from the link
    output logic                   cand_valid_o,
    output hdr_t                   cand_hdr_o,
    input  logic                   issue_i,

    // Oldest request that carries data: its data is complete, and it is a
    // write of the whole word with every byte enabled
    output logic                   wdata_valid_o,
    output logic                   wdata_whole_o,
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
  // in the flit buffer across an owner change keeps the old owner. The bit
  // is meaningless on data flits.
  typedef struct packed {
    logic    owned;
    req_pl_t flit;
  } flit_t;

  // ==========================================================================
  // Flit buffer
  // ==========================================================================
  // Requests reach a bank on VC 0 only (jv_pkg::req_vc), and the stop builds
  // no bank buffer on VC 1, so the flits of one packet arrive together. A
  // flit that finds the buffer empty and is taken at once bypasses it.
  // Either way it leaves the buffer in that cycle and returns a credit.
  flit_t     in_flit;
  flit_t     buf_flit;
  logic      buf_valid;
  logic      buf_push;
  logic      buf_pop;
  logic      avail;
  logic      take;
  flit_t     flit;
  logic      credit_q;

  // Only the partition field of an arriving head is used here
  /* verilator lint_off UNUSEDSIGNAL */
  req_head_t in_head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_head       = req_head_t'(in_payload_i.data);
  assign in_flit.owned = owned_i && (in_head.part == owner_i);
  assign in_flit.flit  = in_payload_i;

  assign avail    = buf_valid || in_valid_i;
  assign flit     = buf_valid ? buf_flit : in_flit;
  assign buf_push = in_valid_i && !(!buf_valid && take);
  assign buf_pop  = buf_valid && take;

  // The sender holds a credit for every flit, so the buffer never refuses
  // a push, and its count is read by the bound checker only.
  /* verilator lint_off PINCONNECTEMPTY */
  jv_fifo #(
      .WIDTH($bits(flit_t)),
      .DEPTH(VC_DEPTH)
  ) u_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(buf_push),
      .push_ready_o(),
      .push_data_i (in_flit),
      .pop_valid_o (buf_valid),
      .pop_ready_i (buf_pop),
      .pop_data_o  (buf_flit),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= take;
    end
  end

  // The credit is not masked with rst_ni, which would put reset on the path
  // through the stop back into issue. A credit left in the first reset cycle
  // reaches a sender that is reset in the same cycle.
  assign in_credit_o = N_VC'(credit_q);

  // ==========================================================================
  // Packet assembly
  // ==========================================================================
  logic                   lock_q;
  logic [2:0]             left_q;
  logic [CHUNK_W-1:0]     chunk_q;
  logic                   full_q;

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
  logic                   flit_full;
  hdr_t                   head_hdr;

  assign head       = req_head_t'(flit.flit.data);
  assign head_flits = req_data_flits(head.op, head.size);
  assign flit_full  = &flit.flit.mask;

  assign head_take  = avail && !lock_q && !hdr_full;
  assign data_take  = avail && lock_q && !wdata_full;
  assign take       = head_take || data_take;

  assign head_hdr = '{
      op:     head.op,
      size:   head.size,
      row:    head.addr[BANK_ADDR_W-1:WORD_OFS_W],
      offset: head.addr[WORD_OFS_W-1:0],
      src:    head.src,
      tag:    head.tag,
      owned:  flit.owned
  };

  // A one-flit packet places its flit at the chunk of its address. The
  // packet is a whole-word write while all four of its flits have every
  // mask bit set.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lock_q  <= 1'b0;
      left_q  <= '0;
      chunk_q <= '0;
      full_q  <= 1'b0;
    end else if (head_take) begin
      lock_q  <= (head_flits != '0);
      left_q  <= head_flits;
      chunk_q <= (head_flits == 3'd1) ? head.addr[WORD_OFS_W-1:CHUNK_LSB] : '0;
      full_q  <= (head_flits == 3'(CHUNKS));
    end else if (data_take) begin
      left_q  <= left_q - 1'b1;
      chunk_q <= chunk_q + 1'b1;
      full_q  <= full_q && flit_full;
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
  // visible with the last flit of its packet. It stays in the queue until
  // its request leaves stage X, so the pipeline does not carry the word.
  // Issue reads only the whole-word flag of an entry.
  wdata_t                  wdata_mem_q [WDATA_DEPTH];
  logic [WDATA_DEPTH-1:0]  wdata_whole_q;
  logic [WDATA_PTR_W-1:0]  wdata_wr_q;
  logic [WDATA_PTR_W-1:0]  wdata_iss_q;
  logic [WDATA_PTR_W-1:0]  wdata_rd_q;
  logic [WDATA_CNT_W-1:0]  wdata_cnt_q;
  logic [WDATA_CNT_W-1:0]  wdata_avail_q;
  logic                    wdata_push;

  assign wdata_full    = (wdata_cnt_q == WDATA_CNT_W'(WDATA_DEPTH));
  assign wdata_push    = data_take && (left_q == 3'd1);
  assign wdata_valid_o = (wdata_avail_q != '0);
  assign wdata_whole_o = wdata_whole_q[wdata_iss_q];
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

  // Entry storage, not reset. The chunks of a one-flit packet other than
  // its own keep stale bytes and mask bits, which stage X masks by size.
  always_ff @(posedge clk_i) begin
    if (data_take) begin
      wdata_mem_q[wdata_wr_q].mask[chunk_q*FLIT_MASK_W+:FLIT_MASK_W] <= flit.flit.mask;
      wdata_mem_q[wdata_wr_q].data[chunk_q*FLIT_DATA_W+:FLIT_DATA_W] <= flit.flit.data;
    end
    if (wdata_push) begin
      wdata_whole_q[wdata_wr_q] <= full_q && flit_full;
    end
  end

endmodule
