// ============================================================================
// jv_ni_req.sv : Request accept, window check and packet injection
// ============================================================================

module jv_ni_req
  import jv_pkg::*;
  import jv_ni_pkg::*;
#(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4,
    // Injection queue per request VC, in flits
    parameter int unsigned VC0_QUEUE = 3,
    parameter int unsigned VC1_QUEUE = 1
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NODE_W-1:0] node_i,

    // Requesters, one 64-byte word image each
    input  logic  [N_PORTS-1:0]                  req_valid_i,
    output logic  [N_PORTS-1:0]                  req_ready_o,
    input  op_e   [N_PORTS-1:0]                  req_op_i,
    input  size_e [N_PORTS-1:0]                  req_size_i,
    input  logic  [N_PORTS-1:0][    PADDR_W-1:0] req_addr_i,
    input  logic  [N_PORTS-1:0][     LINE_W-1:0] req_wdata_i,
    input  logic  [N_PORTS-1:0][LINE_MASK_W-1:0] req_wmask_i,

    // Tag pools
    input  logic [N_PORTS-1:0]                tag_free_i,
    input  logic [N_PORTS-1:0][MAX_IDX_W-1:0] tag_idx_i,
    output logic [N_PORTS-1:0]                alloc_o,
    output logic                              alloc_multi_o,

    // Refused request, answered locally
    output logic                 refuse_o,
    output logic [   PORT_W-1:0] refuse_port_o,
    output logic [MAX_IDX_W-1:0] refuse_idx_o,

    // Applied configuration
    input part_cfg_t cfg_i,
    input epoch_t    epoch_i,
    input logic      cfg_ready_i,

    // Request network
    jv_link_if.tx req_out,

    output logic idle_o
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned  NODES     = MESH_COLS * MESH_ROWS;
  localparam int unsigned  CREDIT_W  = $clog2(VC_DEPTH + 1);
  localparam int unsigned  FLIT_W    = $bits(req_flit_t);
  localparam int unsigned  ROOM_W    = 4;
  localparam int unsigned  WORD_W    = 15;
  localparam int unsigned  SPAN_W    = 4;

  localparam logic [NODE_W-1:0] SYNC_NODE = NODE_W'(NODES - 1);
  // verilog_format: on

  // ==========================================================================
  // Accept stage
  // ==========================================================================
  logic  [    N_PORTS-1:0] eligible;
  logic  [    N_PORTS-1:0] grant;
  logic  [     PORT_W-1:0] grant_idx;
  logic                    grant_valid;
  logic                    accept;

  logic                    s1_valid_q;
  logic  [     PORT_W-1:0] s1_port_q;
  logic  [  MAX_IDX_W-1:0] s1_idx_q;
  op_e                     s1_op_q;
  size_e                   s1_size_q;
  logic  [    PADDR_W-1:0] s1_addr_q;
  logic  [     LINE_W-1:0] s1_wdata_q;
  logic  [LINE_MASK_W-1:0] s1_wmask_q;
  logic  [            2:0] s1_flit_q;
  logic                    s1_move;
  logic                    s1_last;
  logic                    s1_ready;

  logic  [       N_VC-1:0] vc_room_ok_1;
  logic  [       N_VC-1:0] vc_room_ok_2;
  logic  [       N_VC-1:0] vc_room_ok_5;
  logic  [    N_PORTS-1:0] fits;

  // A port is eligible only while its VC has room for the whole packet
  always_comb begin
    for (int unsigned p = 0; p < N_PORTS; p++) begin
      case (req_flits(req_op_i[p], req_size_i[p]))
        3'd1:    fits[p] = vc_room_ok_1[addr_vc(req_addr_i[p])];
        3'd2:    fits[p] = vc_room_ok_2[addr_vc(req_addr_i[p])];
        default: fits[p] = vc_room_ok_5[addr_vc(req_addr_i[p])];
      endcase
    end
  end

  assign eligible = req_valid_i & tag_free_i & fits;

  jv_rr_arb #(
      .N(N_PORTS)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (eligible),
      .advance_i    (accept),
      .grant_o      (grant),
      .grant_idx_o  (grant_idx),
      .grant_valid_o(grant_valid)
  );

  assign s1_ready      = !s1_valid_q || (s1_move && s1_last);
  assign accept        = rst_ni && cfg_ready_i && grant_valid && s1_ready;
  assign req_ready_o   = accept ? grant : '0;
  assign alloc_o       = req_ready_o;

  // Only read responses above 16 bytes take four beats
  assign alloc_multi_o = (rsp_flits(req_op_i[grant_idx], req_size_i[grant_idx]) == 3'd4);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_port_q  <= '0;
      s1_idx_q   <= '0;
      s1_op_q    <= OP_READ;
      s1_size_q  <= SZ_1;
      s1_addr_q  <= '0;
      s1_flit_q  <= '0;
    end else begin
      if (accept) begin
        s1_valid_q <= 1'b1;
        s1_port_q  <= grant_idx;
        s1_idx_q   <= tag_idx_i[grant_idx];
        s1_op_q    <= req_op_i[grant_idx];
        s1_size_q  <= req_size_i[grant_idx];
        s1_addr_q  <= req_addr_i[grant_idx];
        s1_flit_q  <= '0;
      end else if (s1_move && s1_last) begin
        s1_valid_q <= 1'b0;
      end else if (s1_move) begin
        s1_flit_q <= s1_flit_q + 1'b1;
      end
    end
  end

  // Write data, not reset
  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_wdata_q <= req_wdata_i[grant_idx];
      s1_wmask_q <= req_wmask_i[grant_idx];
    end
  end

  // ==========================================================================
  // Region decode and window check
  // ==========================================================================
  logic                  in_sync;
  logic                  in_smem;
  logic                  in_dram;
  logic                  misaligned;
  logic [           5:0] size_mask;
  logic [    SPAN_W-1:0] bank_mask;
  logic                  bank_cfg_ok;
  logic [          20:0] smem_offset;
  logic [    WORD_W-1:0] smem_word;
  logic [    SPAN_W-1:0] bank_sel;
  logic [    NODE_W-1:0] bank_node;
  logic [BANK_ROW_W-1:0] bank_row;
  logic                  smem_ok;
  logic [          30:0] dram_offset;
  logic [          30:0] dram_mask;
  logic                  dram_ok;
  logic [   DRAM_AW-1:0] dram_addr;
  logic                  is_atomic;
  logic                  is_store;
  logic                  port_ok;
  logic                  region_ok;
  logic                  refused;

  assign in_sync = (s1_addr_q[31:16] == SYNC_BASE[31:16]);
  assign in_smem = (s1_addr_q[31:21] == SMEM_BASE[31:21]);
  assign in_dram = s1_addr_q[31];

  assign size_mask = 6'((7'd1 << s1_size_q) - 7'd1);
  assign misaligned = ((s1_addr_q[5:0] & size_mask) != '0) || (s1_size_q > SZ_64);

  // Shared window: bank count is 1 << bank_log2, at most 16
  always_comb begin
    bank_mask   = '0;
    bank_cfg_ok = 1'b1;
    case (cfg_i.bank_log2)
      3'd0:    bank_mask = 4'b0000;
      3'd1:    bank_mask = 4'b0001;
      3'd2:    bank_mask = 4'b0011;
      3'd3:    bank_mask = 4'b0111;
      3'd4:    bank_mask = 4'b1111;
      default: bank_cfg_ok = 1'b0;
    endcase
  end

  assign smem_offset = s1_addr_q[20:0];
  assign smem_word = smem_offset[20:6];
  assign bank_sel = smem_word[SPAN_W-1:0] & bank_mask;
  assign bank_node = cfg_i.bank_list[bank_sel];
  assign bank_row = BANK_ROW_W'(smem_word >> cfg_i.bank_log2);
  assign smem_ok     = bank_cfg_ok && ((smem_offset[20:17] & ~bank_mask) == '0)
                       && (32'(bank_node) < NODES);

  // DRAM window: 1 << dram_log2 bytes, aligned to its size
  assign dram_offset = s1_addr_q[30:0];
  assign dram_mask = (cfg_i.dram_log2 >= 5'd31) ? '1 : 31'((32'd1 << cfg_i.dram_log2) - 32'd1);
  assign dram_ok = cfg_i.dram_en && ((dram_offset & ~dram_mask) == '0);
  assign dram_addr = cfg_i.dram_base + DRAM_AW'(dram_offset);

  // Access rules per region and port
  assign is_atomic = (s1_op_q == OP_LR) || (s1_op_q == OP_SC) || is_amo(s1_op_q);
  assign is_store = (s1_op_q != OP_READ) && (s1_op_q != OP_LR);

  always_comb begin
    case (s1_port_q)
      PORT_ICACHE: port_ok = (s1_op_q == OP_READ) && !in_sync;
      PORT_LSU:    port_ok = is_store ? (s1_size_q <= SZ_8) : (s1_size_q <= SZ_16);
      default:     port_ok = !in_sync;
    endcase
  end

  always_comb begin
    if (in_sync) begin
      region_ok = !is_atomic && (s1_size_q <= SZ_8);
    end else if (in_smem) begin
      region_ok = smem_ok;
    end else if (in_dram) begin
      region_ok = dram_ok && !is_atomic;
    end else begin
      region_ok = 1'b0;
    end
  end

  assign refused       = !cfg_i.valid || misaligned || !port_ok || !region_ok;

  // A refused request still steps through its flit slots without sending,
  // which keeps the window check out of the requester's ready path
  assign refuse_o      = s1_valid_q && refused && (s1_flit_q == '0) && s1_move;
  assign refuse_port_o = s1_port_q;
  assign refuse_idx_o  = s1_idx_q;

  // ==========================================================================
  // Packetizer
  // ==========================================================================
  req_head_t                   head;
  dest_t                       dst;
  logic      [            2:0] data_flits;
  logic      [            1:0] chunk;
  logic      [LINE_MASK_W-1:0] access_mask;
  logic      [LINE_MASK_W-1:0] byte_mask;
  req_flit_t                   s1_flit;
  logic                        s1_vc;

  always_comb begin
    if (in_sync) begin
      dst.node = SYNC_NODE;
      dst.ep   = EP_SYNC;
    end else if (in_dram) begin
      dst.node = '0;
      dst.ep   = EP_SYS;
    end else begin
      dst.node = bank_node;
      dst.ep   = EP_BANK;
    end
  end

  always_comb begin
    head       = '0;
    head.epoch = epoch_i;
    head.part  = cfg_i.part;
    head.tag   = tag_encode(s1_port_q, s1_idx_q);
    head.src   = '{node: node_i, ep: EP_TILE};
    head.size  = s1_size_q;
    head.op    = s1_op_q;
    if (in_sync) begin
      head.addr = NET_ADDR_W'(s1_addr_q[15:0]);
    end else if (in_dram) begin
      head.addr = dram_addr;
    end else begin
      head.addr = NET_ADDR_W'({bank_row, smem_offset[WORD_OFS_W-1:0]});
    end
  end

  // Bytes touched by the access within its 64-byte word
  always_comb begin
    for (int unsigned i = 0; i < LINE_MASK_W; i++) begin
      access_mask[i] = ((6'(i) & ~size_mask) == (s1_addr_q[5:0] & ~size_mask));
    end
  end

  assign byte_mask  = access_mask & s1_wmask_q;
  assign s1_vc      = addr_vc(s1_addr_q);
  assign data_flits = req_data_flits(s1_op_q, s1_size_q);
  assign chunk      = (data_flits == 3'd1) ? s1_addr_q[5:4] : 2'(s1_flit_q - 3'd1);
  assign s1_last    = (s1_flit_q == data_flits);

  always_comb begin
    s1_flit.vc   = s1_vc;
    s1_flit.head = (s1_flit_q == '0);
    s1_flit.tail = (s1_flit_q == data_flits);
    s1_flit.dst  = dst;
    if (s1_flit_q == '0) begin
      s1_flit.payload.mask = '0;
      s1_flit.payload.data = head;
    end else begin
      s1_flit.payload.mask = byte_mask[chunk*FLIT_MASK_W+:FLIT_MASK_W];
      s1_flit.payload.data = s1_wdata_q[chunk*FLIT_DATA_W+:FLIT_DATA_W];
    end
  end

  // ==========================================================================
  // Injection queues and link register
  // ==========================================================================
  // Each VC has its own queue, and the link takes their heads in turn. A flit
  // skips its queue when the queue is empty, it has a credit and no queue
  // sends, which keeps the unloaded path at one stage.
  logic      [        N_VC-1:0]                inj_push;
  logic      [        N_VC-1:0]                inj_push_ready;
  logic      [        N_VC-1:0]                inj_valid;
  req_flit_t [        N_VC-1:0]                inj_flit;
  logic      [        N_VC-1:0][   ROOM_W-1:0] inj_free;
  logic      [        N_VC-1:0]                queue_ready;
  logic      [        N_VC-1:0]                take_queue;
  logic                                        direct;
  logic                                        take_direct;
  logic                                        last_vc_q;

  logic      [        N_VC-1:0][ CREDIT_W-1:0] credit_q;
  logic      [        N_VC-1:0]                credit_ok;
  logic      [        N_VC-1:0]                sent;
  logic      [        N_VC-1:0][   ROOM_W-1:0] owed;
  logic      [        N_VC-1:0][   ROOM_W-1:0] room;
  logic                                        tx_valid_q;
  req_flit_t                                   tx_flit_q;

  always_comb begin
    for (int unsigned v = 0; v < N_VC; v++) begin
      credit_ok[v] = (credit_q[v] != '0);
    end
  end

  for (genvar v = 0; v < N_VC; v++) begin : g_queue
    localparam int unsigned DEPTH = (v == 0) ? VC0_QUEUE : VC1_QUEUE;

    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic [ FLIT_W-1:0] pop_data;
    logic [COUNT_W-1:0] count;

    jv_fifo #(
        .WIDTH(FLIT_W),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(inj_push[v]),
        .push_ready_o(inj_push_ready[v]),
        .push_data_i (FLIT_W'(s1_flit)),
        .pop_valid_o (inj_valid[v]),
        .pop_ready_i (take_queue[v]),
        .pop_data_o  (pop_data),
        .count_o     (count)
    );

    assign inj_flit[v] = req_flit_t'(pop_data);
    assign inj_free[v] = ROOM_W'(DEPTH) - ROOM_W'(count);
  end

  // Link turn between the queues
  always_comb begin
    for (int unsigned v = 0; v < N_VC; v++) begin
      queue_ready[v] = inj_valid[v] && credit_ok[v];
    end
    take_queue = queue_ready;
    if (queue_ready == '1) begin
      take_queue = last_vc_q ? 2'b01 : 2'b10;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_vc_q <= 1'b0;
    end else if (take_queue != '0) begin
      last_vc_q <= take_queue[1];
    end
  end

  assign direct      = !inj_valid[s1_vc] && credit_ok[s1_vc] && (take_queue == '0);
  assign take_direct = s1_valid_q && !refused && direct;

  // The packetizer moves whenever the queue of its VC has an entry, and the
  // room check at accept bounds that wait to three cycles
  assign s1_move     = s1_valid_q && inj_push_ready[s1_vc];

  always_comb begin
    for (int unsigned v = 0; v < N_VC; v++) begin
      inj_push[v] = s1_valid_q && !refused && !direct && (s1_vc == VC_W'(v)) && inj_push_ready[v];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_valid_q <= 1'b0;
    end else begin
      tx_valid_q <= (take_queue != '0) || take_direct;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_queue[0]) begin
      tx_flit_q <= inj_flit[0];
    end else if (take_queue[1]) begin
      tx_flit_q <= inj_flit[1];
    end else if (take_direct) begin
      tx_flit_q <= s1_flit;
    end
  end

  // Credits per VC
  always_comb begin
    for (int unsigned v = 0; v < N_VC; v++) begin
      sent[v] = take_queue[v] || (take_direct && (s1_vc == VC_W'(v)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned v = 0; v < N_VC; v++) begin
        credit_q[v] <= CREDIT_W'(VC_DEPTH);
      end
    end else begin
      for (int unsigned v = 0; v < N_VC; v++) begin
        credit_q[v] <= credit_q[v] - CREDIT_W'(sent[v]) + CREDIT_W'(req_out.credit[v]);
      end
    end
  end

  // Room per VC for the next packet: credits, including the one returning
  // now, plus free queue entries, less the flits the packetizer still owes.
  // Every flit the packetizer moves takes one of the two, and a queue pop
  // trades an entry for a credit, so room only grows between accepts.
  always_comb begin
    for (int unsigned v = 0; v < N_VC; v++) begin
      owed[v] = '0;
      if (s1_valid_q && (s1_vc == VC_W'(v))) begin
        owed[v] = ROOM_W'(data_flits) + ROOM_W'(1) - ROOM_W'(s1_flit_q);
      end
      room[v] = ROOM_W'(credit_q[v]) + ROOM_W'(req_out.credit[v]) + inj_free[v] - owed[v];
      vc_room_ok_1[v] = (room[v] >= ROOM_W'(1));
      vc_room_ok_2[v] = (room[v] >= ROOM_W'(2));
      vc_room_ok_5[v] = (room[v] >= ROOM_W'(5));
    end
  end

  assign req_out.valid   = tx_valid_q && rst_ni;
  assign req_out.vc      = tx_flit_q.vc;
  assign req_out.head    = tx_flit_q.head;
  assign req_out.tail    = tx_flit_q.tail;
  assign req_out.dst     = tx_flit_q.dst;
  assign req_out.payload = tx_flit_q.payload;

  assign idle_o          = !s1_valid_q && (inj_valid == '0) && !tx_valid_q;

endmodule
