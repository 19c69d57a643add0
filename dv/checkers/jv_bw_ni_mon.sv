// ============================================================================
// jv_bw_ni_mon.sv : VLSU round trips seen at the NI
// ============================================================================

module jv_bw_ni_mon
  import jv_pkg::*;
#(
    parameter int unsigned VLSU_TAGS = 16
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NODE_W-1:0] node_i,
    input part_cfg_t         cfg,

    // VLSU requester port
    input logic                   req_valid,
    input logic                   req_ready,
    input op_e                    req_op,
    input size_e                  req_size,
    input logic [  PADDR_W-1:0]   req_addr,
    input logic                   rsp_valid,
    input logic                   rsp_ready,
    input status_e                rsp_status,
    input logic [          1:0]   rsp_beat,
    input logic                   rsp_last,
    input logic [FLIT_DATA_W-1:0] rsp_data,

    // Request link
    input logic                tx_valid,
    input logic                tx_head,
    input dest_t               tx_dst,
    input logic [REQ_PL_W-1:0] tx_payload,

    // Response link
    input logic                rx_valid,
    input logic                rx_head,
    input logic                rx_tail,
    input logic [RSP_PL_W-1:0] rx_payload
);

  import jv_bw_mon_pkg::*;

  localparam int unsigned N_TAGS = 1 << TAG_W;

  typedef struct packed {
    logic [PADDR_W-1:0]             addr;
    op_e                            op;
    size_e                          size;
    logic                           routed;
    dest_t                          dst;
    logic [NET_ADDR_W-1:0]          net_addr;
    logic [63:0]                    accepted;
    logic [31:0]                    age;
    logic                           sent;
    logic [TAG_W-1:0]               tag;
    logic                           visited;
    visit_t                         visit;
    logic [3:0]                     beats;
    logic [3:0][FLIT_DATA_W-1:0]    data;
    logic [63:0]                    last_in;
    logic                           complete;
    logic [63:0]                    oldest_at;
  } read_t;

  bit          enabled;
  read_t       reads      [$];
  longint      first_seq;
  longint      tag_seq    [N_TAGS];
  bit          vlsu_busy  [N_TAGS];
  bit          other_busy [N_TAGS];
  dest_t       other_dst  [N_TAGS];
  bit          started;
  tile_stats_t stats;

  initial enabled = $test$plusargs("bw_breakdown");

  // ==========================================================================
  // Address to network destination
  // ==========================================================================
  function automatic read_t route(read_t r);
    logic [PADDR_W-1:0] offset;
    logic [14:0]        word;
    r.routed = 1'b0;
    if (r.addr >= SMEM_BASE && (r.addr - SMEM_BASE) < (PADDR_W'(BANK_BYTES) << cfg.bank_log2)) begin
      offset     = r.addr - SMEM_BASE;
      word       = offset[20:6];
      r.routed   = cfg.valid;
      r.dst.node = cfg.bank_list[word & 15'((1 << cfg.bank_log2) - 1)];
      r.dst.ep   = EP_BANK;
      r.net_addr = NET_ADDR_W'({(word >> cfg.bank_log2), offset[5:0]});
    end else if (r.addr >= DRAM_BASE) begin
      offset     = r.addr - DRAM_BASE;
      r.routed   = cfg.valid && cfg.dram_en && (64'(offset) < (64'd1 << cfg.dram_log2));
      r.dst.node = '0;
      r.dst.ep   = EP_SYS;
      r.net_addr = cfg.dram_base + NET_ADDR_W'(offset);
    end
    return r;
  endfunction

  function automatic int unsigned cycles_of(longint span, string what);
    if (period <= 0) begin
      error("clock period not measured");
      return 0;
    end
    if (span < 0 || span % period != 0) begin
      error($sformatf("tile %0d: %s spans %0d time units", node_i, what, span));
      return 0;
    end
    return int'(span / period);
  endfunction

  // ==========================================================================
  // Completed read
  // ==========================================================================
  function automatic void finish(read_t r);
    int unsigned segment[N_SEGMENTS];
    int unsigned sum;
    int unsigned behind;
    longint      delivered;
    delivered = longint'($time);

    if (!r.sent) begin
      if (r.routed || rsp_status == ST_OK) begin
        error($sformatf("tile %0d: VLSU request at %h answered but never sent", node_i, r.addr));
      end
      return;
    end
    if (!r.complete) begin
      error($sformatf("tile %0d: tag %0d delivered before its last flit", node_i, r.tag));
      return;
    end
    if (r.dst.ep != EP_BANK || r.op != OP_READ) begin
      stats.others += 1;
      return;
    end
    if (!r.visited) begin
      error($sformatf("tile %0d: read of %h has no bank record", node_i, r.addr));
      return;
    end
    if (r.visit.bank != r.dst.node || r.visit.addr != r.net_addr || r.visit.op != OP_READ) begin
      error($sformatf("tile %0d: tag %0d matched bank %0d address %h, expected bank %0d %h",
                      node_i, r.tag, r.visit.bank, r.visit.addr, r.dst.node, r.net_addr));
      return;
    end

    // Segments, each from the timestamps at its two ends
    segment[0] = cycles_of(longint'(r.visit.arrive) - longint'(r.accepted), "request");
    segment[1] = cycles_of(longint'(r.visit.issue) - longint'(r.visit.arrive), "bank queue");
    segment[2] = cycles_of(longint'(r.visit.first_out) - longint'(r.visit.issue), "service");
    segment[3] = cycles_of(longint'(r.last_in) - longint'(r.visit.first_out), "response");
    segment[4] = cycles_of(delivered - longint'(r.last_in), "reorder wait");
    sum = 0;
    for (int s = 0; s < int'(N_SEGMENTS); s++) sum += segment[s];

    // The age counts NI clock edges, independent of the timestamps
    if (sum != r.age) begin
      error($sformatf("tile %0d: read of %h segments add to %0d, round trip %0d", node_i, r.addr,
                      sum, r.age));
      return;
    end
    for (int s = 0; s < int'(N_SEGMENTS); s++) samples[s].push_back(segment[s]);
    samples[N_SEGMENTS].push_back(r.age);

    // Reorder wait split at the later of the last flit and the delivery of
    // every older read
    behind = 0;
    if (longint'(r.oldest_at) > longint'(r.last_in)) begin
      behind = cycles_of(longint'(r.oldest_at) - longint'(r.last_in), "wait behind older");
    end
    reorder_parts[0].push_back(behind);
    reorder_parts[1].push_back(segment[4] - behind);
    stats.reads += 1;
  endfunction

  // ==========================================================================
  // Events, in the order they can happen within one edge
  // ==========================================================================
  always @(posedge clk_i) begin
    if (enabled && !rst_ni) begin
      if (reads.size() != 0) error($sformatf("tile %0d: reset with %0d reads open", node_i,
                                             reads.size()));
      reads_open -= reads.size();
      reads.delete();
      foreach (vlsu_busy[i]) vlsu_busy[i] = 1'b0;
      started = 1'b0;
      stats   = '0;
      tiles[node_i] = '0;
      foreach (other_busy[i]) other_busy[i] = 1'b0;
    end else if (enabled) begin
      req_head_t head;
      rsp_pl_t   flit;
      head = req_head_t'(tx_payload[FLIT_DATA_W-1:0]);
      flit = rsp_pl_t'(rx_payload);
      tile_seen[node_i] = 1'b1;

      foreach (reads[i]) reads[i].age += 1;

      // Issue side, for the cycle that ends at this edge
      if (req_valid && req_ready) started = 1'b1;
      if (started) begin
        stats.cycles += 1;
        stats.outstanding_sum += 64'(reads.size());
        if (!req_valid && reads.size() < VLSU_TAGS) stats.idle_free += 1;
        if (req_valid && !req_ready) stats.refused += 1;
        if (rsp_valid && !rsp_ready) stats.held += 1;
      end

      // Accepted request
      if (req_valid && req_ready) begin
        read_t r;
        r          = '0;
        r.addr     = req_addr;
        r.op       = req_op;
        r.size     = req_size;
        r.accepted = 64'($time);
        if (reads.size() == 0) r.oldest_at = r.accepted;
        reads.push_back(route(r));
        reads_open += 1;
      end

      // Request head, from this or another requester. Each request VC keeps
      // acceptance order, so the head can only be the oldest unsent VLSU
      // request of its VC.
      if (tx_valid && tx_head) begin
        int oldest;
        oldest = -1;
        foreach (reads[i]) begin
          if (oldest < 0 && reads[i].routed && !reads[i].sent &&
              req_vc(reads[i].dst) == req_vc(tx_dst)) begin
            oldest = i;
          end
        end
        if (vlsu_busy[head.tag] || other_busy[head.tag]) begin
          error($sformatf("tile %0d: tag %0d sent while in use", node_i, head.tag));
        end
        if (oldest >= 0 && reads[oldest].dst == tx_dst && reads[oldest].op == head.op &&
            reads[oldest].size == head.size && reads[oldest].net_addr == head.addr) begin
          if (head.src != dest_t'({node_i, EP_TILE})) begin
            error($sformatf("tile %0d: head source %h", node_i, head.src));
          end
          reads[oldest].sent  = 1'b1;
          reads[oldest].tag   = head.tag;
          tag_seq[head.tag]   = first_seq + oldest;
          vlsu_busy[head.tag] = 1'b1;
        end else begin
          other_busy[head.tag] = 1'b1;
          other_dst[head.tag]  = tx_dst;
        end
      end

      // Response flit
      if (rx_valid) begin
        if (vlsu_busy[flit.tag]) begin
          int index;
          index = int'(tag_seq[flit.tag] - first_seq);
          if (index < 0) begin
            error($sformatf("tile %0d: flit of tag %0d after its read was delivered", node_i,
                            flit.tag));
            vlsu_busy[flit.tag] = 1'b0;
          end else if (rx_head && reads[index].dst.ep == EP_BANK) begin
            int unsigned key;
            key = visit_key(dest_t'({node_i, EP_TILE}), flit.tag);
            if (visits[key].size() == 0) begin
              error($sformatf("tile %0d: tag %0d arrived before its bank sent it", node_i,
                              flit.tag));
            end else begin
              reads[index].visit   = visits[key].pop_front();
              reads[index].visited = 1'b1;
            end
          end
          if (index >= 0) begin
            reads[index].data[flit.beat]  = flit.data;
            reads[index].beats[flit.beat] = 1'b1;
            if (rx_tail) begin
              reads[index].last_in  = 64'($time);
              reads[index].complete = 1'b1;
              vlsu_busy[flit.tag]   = 1'b0;
            end
          end
        end else if (other_busy[flit.tag]) begin
          if (rx_head && other_dst[flit.tag].ep == EP_BANK) begin
            int unsigned key;
            key = visit_key(dest_t'({node_i, EP_TILE}), flit.tag);
            if (visits[key].size() != 0) void'(visits[key].pop_front());
            else error($sformatf("tile %0d: tag %0d arrived before its bank sent it", node_i,
                                 flit.tag));
          end
          if (rx_tail) other_busy[flit.tag] = 1'b0;
        end else begin
          error($sformatf("tile %0d: response flit with unknown tag %0d", node_i, flit.tag));
        end
      end

      // Beat delivered to the VLSU, in issue order
      if (rsp_valid && rsp_ready) begin
        if (reads.size() == 0) begin
          error($sformatf("tile %0d: VLSU response without a request", node_i));
        end else begin
          if (reads[0].sent && rsp_status == ST_OK) begin
            if (!reads[0].beats[rsp_beat]) begin
              error($sformatf("tile %0d: beat %0d of %h delivered before it arrived", node_i,
                              rsp_beat, reads[0].addr));
            end else if (reads[0].data[rsp_beat] != rsp_data) begin
              error($sformatf("tile %0d: beat %0d of %h differs from tag %0d on the link",
                              node_i, rsp_beat, reads[0].addr, reads[0].tag));
            end
          end
          if (rsp_last) begin
            finish(reads.pop_front());
            if (reads.size() != 0) reads[0].oldest_at = 64'($time);
            first_seq += 1;
            reads_open -= 1;
            stats.open = reads.size();
            tiles[node_i] = stats;
          end
        end
      end
      stats.open = reads.size();
      tiles[node_i].open = stats.open;
    end
  end

endmodule

bind jv_ni jv_bw_ni_mon u_bw_ni_mon (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .node_i    (node_i),
    .cfg       (tcfg.cfg),
    .req_valid (vlsu.req_valid),
    .req_ready (vlsu.req_ready),
    .req_op    (vlsu.req_op),
    .req_size  (vlsu.req_size),
    .req_addr  (vlsu.req_addr),
    .rsp_valid (vlsu.rsp_valid),
    .rsp_ready (vlsu.rsp_ready),
    .rsp_status(vlsu.rsp_status),
    .rsp_beat  (vlsu.rsp_beat),
    .rsp_last  (vlsu.rsp_last),
    .rsp_data  (vlsu.rsp_data),
    .tx_valid  (req_out.valid),
    .tx_head   (req_out.head),
    .tx_dst    (req_out.dst),
    .tx_payload(req_out.payload),
    .rx_valid  (rsp_in.valid),
    .rx_head   (rsp_in.head),
    .rx_tail   (rsp_in.tail),
    .rx_payload(rsp_in.payload)
);
