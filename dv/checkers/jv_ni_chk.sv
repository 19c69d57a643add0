// ============================================================================
// jv_ni_chk.sv : Bound assertions for jv_ni
// ============================================================================

module jv_ni_chk
  import jv_pkg::*;
  import jv_ni_pkg::*;
#(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NODE_W-1:0] node_i,

    // Requester ports, flattened
    input logic    [N_PORTS-1:0]                  req_valid,
    input logic    [N_PORTS-1:0]                  req_ready,
    input op_e     [N_PORTS-1:0]                  req_op,
    input size_e   [N_PORTS-1:0]                  req_size,
    input logic    [N_PORTS-1:0][    PADDR_W-1:0] req_addr,
    input logic    [N_PORTS-1:0]                  rsp_valid,
    input logic    [N_PORTS-1:0]                  rsp_ready,
    input status_e [N_PORTS-1:0]                  rsp_status,
    input logic    [N_PORTS-1:0][            1:0] rsp_beat,
    input logic    [N_PORTS-1:0]                  rsp_last,
    input logic    [N_PORTS-1:0][FLIT_DATA_W-1:0] rsp_data,

    // Request link
    input logic                 tx_valid,
    input logic                 tx_vc,
    input logic                 tx_head,
    input logic                 tx_tail,
    input dest_t                tx_dst,
    input logic  [REQ_PL_W-1:0] tx_payload,
    input logic  [    N_VC-1:0] tx_credit,

    // Response link
    input logic                rx_valid,
    input logic                rx_vc,
    input logic [RSP_PL_W-1:0] rx_payload,
    input logic [    N_VC-1:0] rx_credit,

    // Handshakes at the requester interfaces
    input logic [N_PORTS-1:0]              port_valid,
    input logic [N_PORTS-1:0]              port_ready,
    input logic [N_PORTS-1:0][PADDR_W-1:0] port_addr,

    // Skid buffers of the requester ports
    input logic [N_PORTS-1:0] parked,

    // Tag given with each accept
    input logic [N_PORTS-1:0][MAX_IDX_W-1:0] tag_idx,

    // Refused request, answered locally
    input logic                 refuse,
    input logic [   PORT_W-1:0] refuse_port,
    input logic [MAX_IDX_W-1:0] refuse_idx,

    // Packetizer and injection queues
    input logic                             s1_valid,
    input logic                             s1_move,
    input logic [N_VC-1:0][            3:0] inj_free,
    input logic [N_VC-1:0][            3:0] owed,

    // Internal state
    input logic      [N_VC-1:0][$clog2(VC_DEPTH+1)-1:0] credit_q,
    input logic                                         quiesced,
    input part_cfg_t                                    cfg,
    input epoch_t                                       epoch
);

  // verilog_format: off
  localparam int unsigned NODES   = MESH_COLS * MESH_ROWS;
  localparam int unsigned N_TAGS  = 1 << TAG_W;
  // verilog_format: on

  default clocking cb @(posedge clk_i);
  endclocking

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_no_accept_in_reset :
  assert property (!rst_ni |-> (req_ready == '0))
  else $error("jv_ni: request accepted in reset");
  a_no_flit_in_reset :
  assert property (!rst_ni |-> !tx_valid)
  else $error("jv_ni: flit sent in reset");
  a_no_credit_in_reset :
  assert property (!rst_ni |-> (rx_credit == '0))
  else $error("jv_ni: credit returned in reset");

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  for (genvar p = 0; p < N_PORTS; p++) begin : g_port
    a_ready_needs_valid :
    assert property (disable iff (!rst_ni) req_ready[p] |-> req_valid[p])
    else $error("jv_ni: ready without valid on port %0d", p);
    a_rsp_hold :
    assert property (disable iff (!rst_ni)
        rsp_valid[p] && !rsp_ready[p] |=> rsp_valid[p] && $stable(
        rsp_status[p]
    ) && $stable(
        rsp_beat[p]
    ) && $stable(
        rsp_last[p]
    ) && $stable(
        rsp_data[p]
    ))
    else $error("jv_ni: response changed under backpressure on port %0d", p);
  end

  // Request VC from the region: VC 1 for the DRAM window, VC 0 otherwise
  function automatic int unsigned region_vc(logic [PADDR_W-1:0] addr);
    return (addr >= DRAM_BASE) ? 1 : 0;
  endfunction

  // A request parked at a port leaves before any request on its VC taken later
  for (genvar p = 0; p < N_PORTS; p++) begin : g_parked
    logic older_parked;

    always_comb begin
      older_parked = 1'b0;
      for (int q = 0; q < N_PORTS; q++) begin
        if (q != p && parked[q] && region_vc(req_addr[q]) == region_vc(req_addr[p])) begin
          older_parked = 1'b1;
        end
      end
    end

    a_parked_first :
    assert property (disable iff (!rst_ni) req_ready[p] && !parked[p] |-> !older_parked)
    else $error("jv_ni: a later request on port %0d overtook a parked one on its VC", p);
  end

  // The core holds a remote scalar access in W until every older vector
  // memory instruction has sent its requests, and dispatches no younger one
  // before the access leaves W. The coverage exclusion of c_ni_arb_three
  // rests on this, so a firing here voids that exclusion.
  a_lsu_vlsu_apart :
  assert property (disable iff (!rst_ni) !(port_valid[PORT_LSU] && port_valid[PORT_VLSU]))
  else $error("jv_ni: scalar LSU and VLSU requests presented in one cycle");

  a_one_accept :
  assert property (disable iff (!rst_ni) $onehot0(req_ready))
  else $error("jv_ni: two requests accepted in one cycle");

  // ==========================================================================
  // Request credits
  // ==========================================================================
  int tx_credits[N_VC];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int v = 0; v < N_VC; v++) begin
        tx_credits[v] <= VC_DEPTH;
      end
    end else begin
      for (int v = 0; v < N_VC; v++) begin
        automatic int next = tx_credits[v] + int'(tx_credit[v]) - int'(tx_valid && (tx_vc == v[0]));
        if (tx_valid && tx_vc == v[0]) begin
          a_flit_has_credit :
          assert (tx_credits[v] > 0)
          else $error("jv_ni: flit on VC %0d without credit", v);
        end
        a_credit_range :
        assert (next >= 0 && next <= VC_DEPTH)
        else $error("jv_ni: VC %0d credits %0d out of range", v, next);
        // The counter is taken when the flit is loaded, one cycle before it shows
        a_credit_match :
        assert (int'(credit_q[v]) == tx_credits[v] - int'(tx_valid && (tx_vc == v[0])))
        else
          $error("jv_ni: VC %0d credit counter %0d, expected %0d", v, credit_q[v], tx_credits[v]);
        tx_credits[v] <= next;
      end
    end
  end

  // ==========================================================================
  // Response input occupancy
  // ==========================================================================
  int rx_fill[N_VC];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int v = 0; v < N_VC; v++) begin
        rx_fill[v] <= 0;
      end
    end else begin
      for (int v = 0; v < N_VC; v++) begin
        automatic int next = rx_fill[v] + int'(rx_valid && (rx_vc == v[0])) - int'(rx_credit[v]);
        a_rx_fill :
        assert (next >= 0 && next <= VC_DEPTH)
        else $error("jv_ni: response buffer VC %0d holds %0d flits", v, next);
        rx_fill[v] <= next;
      end
    end
  end

  // ==========================================================================
  // Packets, tags and window
  // ==========================================================================
  req_pl_t                tx_fields;
  req_head_t              tx_head_fields;
  rsp_pl_t                rx_fields;
  logic      [  N_VC-1:0] in_packet_q;
  logic      [       2:0] data_left_q    [N_VC];
  logic      [N_TAGS-1:0] tag_busy_q;
  logic      [       2:0] tag_beats_q    [N_TAGS];

  assign tx_fields      = req_pl_t'(tx_payload);
  assign tx_head_fields = req_head_t'(tx_fields.data);
  assign rx_fields      = rsp_pl_t'(rx_payload);

  function automatic logic in_window(req_head_t h, dest_t d, part_cfg_t c);
    logic        ok;
    int unsigned n;
    ok = c.valid && (h.part == c.part);
    n  = 1 << c.bank_log2;
    case (d.ep)
      EP_BANK: begin
        logic hit;
        hit = 1'b0;
        for (int unsigned i = 0; i < MAX_NODES; i++) begin
          if (i < n && c.bank_list[i] == d.node) begin
            hit = 1'b1;
          end
        end
        ok = ok && hit && (h.addr < NET_ADDR_W'(BANK_BYTES));
      end
      EP_SYS: begin
        logic [DRAM_AW:0] limit;
        limit = {1'b0, c.dram_base} + ((DRAM_AW + 1)'(1) << c.dram_log2);
        ok = ok && c.dram_en && (d.node == '0) && (h.addr >= c.dram_base)
             && ({1'b0, h.addr} < limit);
      end
      EP_SYNC: ok = ok && (d.node == NODE_W'(NODES - 1)) && (h.addr < NET_ADDR_W'(SYNC_BYTES));
      default: ok = 1'b0;
    endcase
    return ok;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_packet_q <= '0;
      for (int v = 0; v < N_VC; v++) begin
        data_left_q[v] <= '0;
      end
      tag_busy_q  <= '0;
    end else begin
      // Request packets
      if (tx_valid) begin
        if (tx_head) begin
          a_head_expected :
          assert (!in_packet_q[tx_vc])
          else $error("jv_ni: head flit inside a packet on VC %0d", tx_vc);
          a_tag_free :
          assert (!tag_busy_q[tx_head_fields.tag])
          else $error("jv_ni: tag %0d reused while outstanding", tx_head_fields.tag);
          a_tag_pool :
          assert (tag_decode(tx_head_fields.tag).valid)
          else $error("jv_ni: tag %0d outside every pool", tx_head_fields.tag);
          a_window :
          assert (in_window(tx_head_fields, tx_dst, cfg))
          else
            $error(
                "jv_ni: request to %0d/%0d addr %h outside the window",
                tx_dst.node,
                tx_dst.ep,
                tx_head_fields.addr
            );
          a_epoch :
          assert (tx_head_fields.epoch == epoch)
          else $error("jv_ni: stale epoch in request");
          a_source :
          assert (tx_head_fields.src.node == node_i && tx_head_fields.src.ep == EP_TILE)
          else $error("jv_ni: wrong source in request");
          a_vc :
          assert (tx_vc == req_vc(tx_dst))
          else $error("jv_ni: request on the wrong VC");
          a_tail :
          assert (tx_tail == (req_data_flits(tx_head_fields.op, tx_head_fields.size) == 3'd0))
          else $error("jv_ni: tail flag wrong on head flit");
          tag_busy_q[tx_head_fields.tag] <= 1'b1;
          tag_beats_q[tx_head_fields.tag] <= rsp_flits(tx_head_fields.op, tx_head_fields.size);
          data_left_q[tx_vc] <= req_data_flits(tx_head_fields.op, tx_head_fields.size);
          in_packet_q[tx_vc] <= !tx_tail;
        end else begin
          a_data_expected :
          assert (in_packet_q[tx_vc] && data_left_q[tx_vc] != '0)
          else $error("jv_ni: data flit outside a packet on VC %0d", tx_vc);
          a_data_tail :
          assert (tx_tail == (data_left_q[tx_vc] == 3'd1))
          else $error("jv_ni: tail flag wrong on data flit");
          data_left_q[tx_vc] <= data_left_q[tx_vc] - 3'd1;
          in_packet_q[tx_vc] <= !tx_tail;
        end
      end

      // Responses close tags
      if (rx_valid) begin
        a_rsp_tag :
        assert (tag_busy_q[rx_fields.tag])
        else $error("jv_ni: response for idle tag %0d", rx_fields.tag);
        if (rx_fields.status != ST_OK || rx_fields.beat == 2'(tag_beats_q[rx_fields.tag] - 3'd1))
        begin
          tag_busy_q[rx_fields.tag] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Response order per requester and sync accesses
  // ==========================================================================
  typedef struct packed {
    logic [2:0] beats;
    logic       sync;
  } pending_t;

  pending_t       pending_q   [N_PORTS] [$];
  logic     [1:0] next_beat_q [N_PORTS];
  int             sync_busy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int p = 0; p < N_PORTS; p++) begin
        pending_q[p].delete();
        next_beat_q[p] <= '0;
      end
      sync_busy_q <= 0;
    end else begin
      automatic int sync_next = sync_busy_q;
      for (int p = 0; p < N_PORTS; p++) begin
        if (rsp_valid[p] && rsp_ready[p]) begin
          a_rsp_expected :
          assert (pending_q[p].size() != 0)
          else $error("jv_ni: response without request on port %0d", p);
          if (pending_q[p].size() != 0) begin
            a_rsp_beat :
            assert (rsp_beat[p] == next_beat_q[p])
            else
              $error("jv_ni: beat %0d, expected %0d on port %0d", rsp_beat[p], next_beat_q[p], p);
            a_rsp_last :
            assert (rsp_last[p] == (rsp_status[p] != ST_OK
                                    || 3'(next_beat_q[p]) == pending_q[p][0].beats - 1))
            else $error("jv_ni: last flag wrong on port %0d", p);
            if (rsp_last[p]) begin
              if (pending_q[p][0].sync) begin
                sync_next--;
              end
              void'(pending_q[p].pop_front());
              next_beat_q[p] <= '0;
            end else begin
              next_beat_q[p] <= next_beat_q[p] + 2'd1;
            end
          end
        end
        if (req_valid[p] && req_ready[p]) begin
          automatic pending_t entry;
          entry.sync  = (p == PORT_LSU) && (req_addr[p][31:16] == SYNC_BASE[31:16]);
          entry.beats = (p != PORT_LSU && rsp_flits(req_op[p], req_size[p]) == 3'd4) ? 3'd4 : 3'd1;
          if (entry.sync) begin
            sync_next++;
            a_one_sync :
            assert (sync_busy_q == 0)
            else $error("jv_ni: second sync access outstanding");
          end
          pending_q[p].push_back(entry);
        end
      end
      sync_busy_q <= sync_next;
    end
  end

  // ==========================================================================
  // Injection order per VC
  // ==========================================================================
  // Each request is stamped with the cycle in which its port took it. The NI
  // must pass requests of one VC on in stamp order, where requests stamped in
  // one cycle may go either way, and send their head flits in that order.
  typedef struct packed {
    longint      stamp;
    int unsigned vc;
  } taken_t;

  longint               cycle_q;
  taken_t               port_taken_q[N_PORTS] [$];
  logic     [TAG_W-1:0] vc_order_q  [N_VC]    [$];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      for (int p = 0; p < N_PORTS; p++) begin
        port_taken_q[p].delete();
      end
      for (int v = 0; v < N_VC; v++) begin
        vc_order_q[v].delete();
      end
    end else begin
      for (int p = 0; p < N_PORTS; p++) begin
        if (port_valid[p] && port_ready[p]) begin
          port_taken_q[p].push_back('{stamp: cycle_q, vc: region_vc(port_addr[p])});
        end
      end
      for (int p = 0; p < N_PORTS; p++) begin
        if (req_valid[p] && req_ready[p]) begin
          a_taken_known :
          assert (port_taken_q[p].size() != 0)
          else $error("jv_ni: port %0d passed on a request it never took", p);
          if (port_taken_q[p].size() != 0) begin
            automatic taken_t mine = port_taken_q[p].pop_front();
            for (int q = 0; q < N_PORTS; q++) begin
              if (q != p && port_taken_q[q].size() != 0) begin
                a_vc_order :
                assert (port_taken_q[q][0].vc != mine.vc
                        || port_taken_q[q][0].stamp >= mine.stamp)
                else
                  $error("jv_ni: port %0d passed on ahead of an older request of port %0d on VC %0d",
                         p, q, mine.vc);
              end
            end
            vc_order_q[mine.vc].push_back(tag_encode(PORT_W'(p), tag_idx[p]));
          end
        end
      end
      if (refuse) begin
        for (int v = 0; v < N_VC; v++) begin
          foreach (vc_order_q[v][i]) begin
            if (vc_order_q[v][i] == tag_encode(refuse_port, refuse_idx)) begin
              vc_order_q[v].delete(i);
              break;
            end
          end
        end
      end
      if (tx_valid && tx_head) begin
        a_sent_known :
        assert (vc_order_q[tx_vc].size() != 0)
        else $error("jv_ni: head flit on VC %0d without an accepted request", tx_vc);
        if (vc_order_q[tx_vc].size() != 0) begin
          a_sent_order :
          assert (vc_order_q[tx_vc][0] == tx_head_fields.tag)
          else
            $error("jv_ni: tag %0d sent on VC %0d ahead of tag %0d",
                   tx_head_fields.tag, tx_vc, vc_order_q[tx_vc][0]);
          void'(vc_order_q[tx_vc].pop_front());
        end
      end
      cycle_q <= cycle_q + 1;
    end
  end

  // The packetizer never owes a VC more flits than that VC has credits and
  // free queue entries, so it waits at most three cycles for either VC
  int s1_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_wait_q <= 0;
    end else begin
      for (int v = 0; v < N_VC; v++) begin
        a_room :
        assert (int'(credit_q[v]) + int'(inj_free[v]) >= int'(owed[v]))
        else $error("jv_ni: VC %0d owes %0d flits with %0d credits and %0d entries", v, owed[v],
                    credit_q[v], inj_free[v]);
      end
      a_s1_wait :
      assert (s1_wait_q <= 3)
      else $error("jv_ni: packetizer held %0d cycles", s1_wait_q);
      s1_wait_q <= (s1_valid && !s1_move) ? s1_wait_q + 1 : 0;
    end
  end

  // Outstanding requests stay within each tag pool
  a_vlsu_tags :
  assert property (disable iff (!rst_ni) pending_q[PORT_VLSU].size() <= VLSU_TAGS);
  a_icache_tags :
  assert property (disable iff (!rst_ni) pending_q[PORT_ICACHE].size() <= ICACHE_TAGS);
  a_lsu_tags :
  assert property (disable iff (!rst_ni) pending_q[PORT_LSU].size() <= LSU_TAGS);

  // Quiesced only with nothing open
  a_quiesced_idle :
  assert property (disable iff (!rst_ni)
      quiesced |-> (pending_q[PORT_ICACHE].size() == 0) && (pending_q[PORT_LSU].size() == 0)
                   && (pending_q[PORT_VLSU].size() == 0) && (tag_busy_q == '0))
  else $error("jv_ni: quiesced with requests open");

endmodule

bind jv_ni jv_ni_chk #(
    .MESH_COLS(MESH_COLS),
    .MESH_ROWS(MESH_ROWS)
) u_ni_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .node_i    (node_i),
    .port_valid ({vlsu.req_valid, lsu.req_valid, icache.req_valid}),
    .port_ready ({vlsu.req_ready, lsu.req_ready, icache.req_ready}),
    .port_addr  ({vlsu.req_addr, lsu.req_addr, icache.req_addr}),
    .parked    (parked),
    .tag_idx    (u_req.tag_idx_i),
    .refuse     (u_req.refuse_o),
    .refuse_port(u_req.refuse_port_o),
    .refuse_idx (u_req.refuse_idx_o),
    .s1_valid   (u_req.s1_valid_q),
    .s1_move    (u_req.s1_move),
    .inj_free   (u_req.inj_free),
    .owed       (u_req.owed),
    .req_valid (u_req.req_valid_i),
    .req_ready (u_req.req_ready_o),
    .req_op    (u_req.req_op_i),
    .req_size  (u_req.req_size_i),
    .req_addr  (u_req.req_addr_i),
    .rsp_valid ({vlsu.rsp_valid, lsu.rsp_valid, icache.rsp_valid}),
    .rsp_ready ({vlsu.rsp_ready, lsu.rsp_ready, icache.rsp_ready}),
    .rsp_status({vlsu.rsp_status, lsu.rsp_status, icache.rsp_status}),
    .rsp_beat  ({vlsu.rsp_beat, lsu.rsp_beat, icache.rsp_beat}),
    .rsp_last  ({vlsu.rsp_last, lsu.rsp_last, icache.rsp_last}),
    .rsp_data  ({vlsu.rsp_data, lsu.rsp_data, icache.rsp_data}),
    .tx_valid  (req_out.valid),
    .tx_vc     (req_out.vc),
    .tx_head   (req_out.head),
    .tx_tail   (req_out.tail),
    .tx_dst    (req_out.dst),
    .tx_payload(req_out.payload),
    .tx_credit (req_out.credit),
    .rx_valid  (rsp_in.valid),
    .rx_vc     (rsp_in.vc),
    .rx_payload(rsp_in.payload),
    .rx_credit (rsp_in.credit),
    .credit_q  (u_req.credit_q),
    .quiesced  (ctrl.quiesced),
    .cfg       (u_cfg.cfg_q),
    .epoch     (u_cfg.epoch_q)
);
