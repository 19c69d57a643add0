// ============================================================================
// tb_link_sink.sv : Checking receiver with random credit return
// ============================================================================

module tb_link_sink
  import jv_router_pkg::*;
  import tb_noc_pkg::*;
#(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4,
    parameter int unsigned X         = 1,
    parameter int unsigned Y         = 2,
    parameter int unsigned PORT      = 0,
    parameter int unsigned PAYLOAD_W = jv_pkg::REQ_PL_W
) (
    input logic clk_i,
    input logic rst_ni,
    jv_link_if.rx link,

    // Extra cycles a flit waits before its slot is freed
    input  int max_delay,
    input  int stall_percent,
    output bit busy_o
);

  localparam int unsigned N_VC = jv_pkg::N_VC;
  // The local output feeds a stop, the others a router input
  localparam int unsigned VC_DEPTH = (PORT == PORT_LOCAL) ? jv_pkg::VC_DEPTH : LINK_DEPTH;

  longint      cycle;
  longint      release_q        [   N_VC] [   $];
  bit          in_pkt           [   N_VC];
  int unsigned cur_src          [   N_VC];
  int unsigned cur_seq          [   N_VC];
  int unsigned cur_idx          [   N_VC];
  int unsigned expect_seq       [N_PORTS] [N_VC];
  int          recv_packets     [N_PORTS] [N_VC];
  int          recv_flits;
  longint      first_flit_cycle;
  longint      last_flit_cycle;

  always_comb begin
    busy_o = 1'b0;
    for (int v = 0; v < N_VC; v++) begin
      if (release_q[v].size() != 0 || in_pkt[v]) begin
        busy_o = 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle       <= 0;
      recv_flits  <= 0;
      link.credit <= '0;
      first_flit_cycle = -1;
      last_flit_cycle  = -1;
      for (int v = 0; v < N_VC; v++) begin
        release_q[v].delete();
        in_pkt[v] = 1'b0;
        for (int s = 0; s < N_PORTS; s++) begin
          expect_seq[s][v]   = 0;
          recv_packets[s][v] = 0;
        end
      end
    end else begin
      logic [N_VC-1:0] credit;
      cycle <= cycle + 1;

      // Receive and check
      if (link.valid) begin
        tag_t                        tag;
        int unsigned                 v;
        logic        [PAYLOAD_W-1:0] expected;
        v = link.vc;
        tag = link.payload[TAG_W-1:0];
        expected = PAYLOAD_W'(make_payload(tag));
        if (first_flit_cycle < 0) begin
          first_flit_cycle = cycle;
        end
        last_flit_cycle = cycle;
        recv_flits <= recv_flits + 1;

        if (link.payload !== expected) begin
          $fatal(1, "sink %0d: payload corrupted (src %0d seq %0d idx %0d)", PORT, tag.src,
                 tag.seq, tag.idx);
        end
        if (tag.vc != link.vc) begin
          $fatal(1, "sink %0d: VC changed from %0d to %0d", PORT, tag.vc, link.vc);
        end
        if (tag.dst != 6'(link.dst)) begin
          $fatal(1, "sink %0d: destination field changed", PORT);
        end
        if (link.head && xy_route(MESH_COLS, X, Y, int'(link.dst.node)) != port_e'(PORT)) begin
          $fatal(1, "sink %0d: packet for node %0d misrouted", PORT, link.dst.node);
        end
        if (link.head != (tag.idx == 0) || link.tail != (tag.idx == tag.len - 1)) begin
          $fatal(1, "sink %0d: head/tail flags wrong (idx %0d len %0d)", PORT, tag.idx, tag.len);
        end

        // Wormhole order within the VC and per-source packet order
        if (link.head) begin
          if (in_pkt[v]) begin
            $fatal(1, "sink %0d: VC %0d head inside an open packet", PORT, v);
          end
          if (tag.seq != 16'(expect_seq[tag.src][v])) begin
            $fatal(1, "sink %0d: src %0d VC %0d seq %0d, expected %0d (loss, duplicate or reorder)",
                   PORT, tag.src, v, tag.seq, expect_seq[tag.src][v]);
          end
          in_pkt[v]  = 1'b1;
          cur_src[v] = tag.src;
          cur_seq[v] = tag.seq;
          cur_idx[v] = 0;
        end else begin
          if (!in_pkt[v] || tag.src != 8'(cur_src[v]) || tag.seq != 16'(cur_seq[v]) ||
              tag.idx != 3'(cur_idx[v] + 1)) begin
            $fatal(1, "sink %0d: VC %0d flit out of its packet (src %0d seq %0d idx %0d)", PORT, v,
                   tag.src, tag.seq, tag.idx);
          end
          cur_idx[v] = tag.idx;
        end
        if (link.tail) begin
          in_pkt[v] = 1'b0;
          expect_seq[tag.src][v]++;
          recv_packets[tag.src][v]++;
        end

        // Buffer slot, freed after a random delay
        if (release_q[v].size() >= VC_DEPTH) begin
          $fatal(1, "sink %0d: VC %0d received beyond its credits", PORT, v);
        end
        release_q[v].push_back(cycle + ((max_delay > 0) ? $urandom_range(max_delay) : 0));
      end

      // Free at most one slot per VC per cycle, credit registered
      credit = '0;
      for (int v = 0; v < N_VC; v++) begin
        if (release_q[v].size() > 0 && release_q[v][0] <= cycle && $urandom_range(
                99
            ) >= stall_percent) begin
          void'(release_q[v].pop_front());
          credit[v] = 1'b1;
        end
      end
      link.credit <= credit;
    end
  end

endmodule
