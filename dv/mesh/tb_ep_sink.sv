// ============================================================================
// tb_ep_sink.sv : Endpoint receiver with buffer and credit return
// ============================================================================

module tb_ep_sink
  import tb_noc_pkg::*;
  import tb_mesh_pkg::*;
#(
    parameter int unsigned COLS      = 4,
    parameter int unsigned NODES     = 16,
    parameter int          NET       = NET_REQ,
    parameter int unsigned PAYLOAD_W = jv_pkg::REQ_PL_W
) (
    input logic         clk_i,
    // Array reset clears the scoreboard, endpoint reset only the endpoint
    input logic         array_rst_ni,
    input logic         rst_ni,
    input int           id_i,
          jv_link_if.rx link
);

  localparam int unsigned N_VC = jv_pkg::N_VC;
  localparam int unsigned VC_DEPTH = jv_pkg::VC_DEPTH;

  longint        release_q [  N_VC] [   $];
  tag_t          held_tag  [  N_VC] [   $];
  bit            seen      [longint];
  bit            in_pkt    [  N_VC];
  int            cur_src   [  N_VC];
  int            cur_seq   [  N_VC];
  int            cur_idx   [  N_VC];
  int            expect_seq[MAX_EP] [N_VC];
  jv_pkg::dest_t own_dest;

  assign own_dest = dest_of(NET, id_i, NODES);

  always @(posedge clk_i) begin
    if (!array_rst_ni) begin
      for (int v = 0; v < N_VC; v++) begin
        for (int s = 0; s < MAX_EP; s++) begin
          expect_seq[s][v] = 0;
        end
      end
      seen.delete();
    end
    if (!rst_ni) begin
      // A reset endpoint loses what it held and returns no credit
      link.credit <= '0;
      for (int v = 0; v < N_VC; v++) begin
        release_q[v].delete();
        held_tag[v].delete();
        in_pkt[v] = 1'b0;
      end
    end else if (active_cols == COLS) begin
      logic [N_VC-1:0] credit;

      if (link.valid) begin
        tag_t                 tag;
        int                   v;
        logic [PAYLOAD_W-1:0] expected;
        v        = int'(link.vc);
        tag      = link.payload[TAG_W-1:0];
        expected = PAYLOAD_W'(make_payload(tag));
        if (first_flit[NET][id_i] < 0) begin
          first_flit[NET][id_i] = cycle;
        end
        last_flit[NET][id_i] = cycle;
        flits_in[NET][id_i]++;

        if (link.payload !== expected) begin
          $fatal(1, "net %0d endpoint %0d: payload corrupted", NET, id_i);
        end
        if (link.dst != own_dest || tag.dst != 6'(own_dest)) begin
          $fatal(1, "net %0d endpoint %0d: flit for %0d/%0d delivered here", NET, id_i,
                 link.dst.node, link.dst.ep);
        end
        // Response routers may move a packet to the other VC at any hop
        if (NET == NET_REQ && tag.vc != link.vc) begin
          $fatal(1, "net %0d endpoint %0d: VC changed", NET, id_i);
        end
        if (link.head != (tag.idx == 0) || link.tail != (tag.idx == tag.len - 1)) begin
          $fatal(1, "net %0d endpoint %0d: head/tail flags wrong", NET, id_i);
        end
        if (link.head) begin
          if (in_pkt[v]) begin
            $fatal(1, "net %0d endpoint %0d: VC %0d packets interleaved", NET, id_i, v);
          end
          // Requests keep their order per source and VC. Saturation reads
          // number every read of a tile, so a bank sees rising numbers with
          // gaps. Responses may overtake each other, so each must arrive
          // exactly once.
          if (NET == NET_REQ && (saturation ? int'(tag.seq) < expect_seq[tag.src][v]
                                            : int'(tag.seq) != expect_seq[tag.src][v])) begin
            $fatal(1, "net %0d endpoint %0d: from %0d VC %0d seq %0d, expected %0d", NET, id_i,
                   tag.src, v, tag.seq, expect_seq[tag.src][v]);
          end
          if (NET == NET_RSP && !saturation) begin
            longint key;
            key = {40'(tag.src), 7'(tag.vc), tag.seq};
            if (seen.exists(key)) begin
              $fatal(1, "net %0d endpoint %0d: from %0d VC %0d seq %0d delivered twice", NET,
                     id_i, tag.src, tag.vc, tag.seq);
            end
            seen[key] = 1'b1;
          end
          head_arrived[NET][id_i] = cycle;
          in_pkt[v] = 1'b1;
          cur_src[v] = int'(tag.src);
          cur_seq[v] = int'(tag.seq);
          cur_idx[v] = 0;
        end else if (!in_pkt[v] || int'(tag.src) != cur_src[v] ||
                     int'(tag.seq) != cur_seq[v] || int'(tag.idx) != cur_idx[v] + 1) begin
          $fatal(1, "net %0d endpoint %0d: VC %0d flit out of its packet", NET, id_i, v);
        end else begin
          cur_idx[v] = int'(tag.idx);
        end
        if (link.tail) begin
          in_pkt[v] = 1'b0;
          expect_seq[tag.src][v] = int'(tag.seq) + 1;
          received[NET][tag.src][id_i]++;
        end

        // Saturation: a tile checks each answer against its open reads
        if (saturation && NET == NET_RSP && id_i < int'(NODES)) begin
          int seq;
          seq = int'(tag.seq);
          if (!sat_bank_of[id_i].exists(seq)) begin
            $fatal(1, "tile %0d: answer from bank %0d with tag %0d, which is not outstanding",
                   id_i, tag.src, seq);
          end
          if (sat_bank_of[id_i][seq] != int'(tag.src)) begin
            $fatal(1, "tile %0d: tag %0d answered by bank %0d, sent to bank %0d", id_i, seq,
                   tag.src, sat_bank_of[id_i][seq]);
          end
          if (int'(tag.len) != SAT_RSP_FLITS) begin
            $fatal(1, "tile %0d: answer of %0d flits", id_i, tag.len);
          end
          if (sat_window) begin
            sat_flits++;
          end
          if (link.tail) begin
            if (sat_window) begin
              sat_answers++;
              sat_round_trip += cycle - sat_issued_at[id_i][seq];
            end
            sat_bank_of[id_i].delete(seq);
            sat_issued_at[id_i].delete(seq);
          end
        end
        if (release_q[v].size() >= VC_DEPTH) begin
          $fatal(1, "net %0d endpoint %0d: VC %0d received beyond its credits", NET, id_i, v);
        end
        release_q[v].push_back(cycle + ((sink_delay[NET][id_i] > 0) ? $urandom_range(
                               sink_delay[NET][id_i]) : 0));
        held_tag[v].push_back(tag);
      end

      // Free one slot per VC per cycle, credit registered
      credit = '0;
      for (int v = 0; v < N_VC; v++) begin
        bit bank_full;
        bank_full = saturation && NET == NET_REQ && id_i < int'(NODES) &&
                    bank_queue[id_i].size() >= SAT_BANK_QUEUE;
        if (!sink_hold[NET][id_i] && !bank_full && release_q[v].size() > 0 &&
            release_q[v][0] <= cycle) begin
          tag_t taken;
          void'(release_q[v].pop_front());
          taken     = held_tag[v].pop_front();
          credit[v] = 1'b1;
          if (saturation && NET == NET_REQ && id_i < int'(NODES)) begin
            sat_req_t request;
            request.tile  = int'(taken.src);
            request.seq   = int'(taken.seq);
            request.ready = cycle + SAT_BANK_LATENCY;
            bank_queue[id_i].push_back(request);
          end
        end
      end
      link.credit <= credit;
    end else begin
      link.credit <= '0;
    end
  end

endmodule
