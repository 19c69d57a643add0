// ============================================================================
// tb_ep_src.sv : Endpoint packet source with credit counters
// ============================================================================

module tb_ep_src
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
          jv_link_if.tx link
);

  localparam int unsigned N_VC = jv_pkg::N_VC;

  int            credits  [  N_VC];
  bit            active;
  int            cur_dst;
  jv_pkg::dest_t cur_dest;
  int            cur_vc;
  int            cur_len;
  int            cur_idx;
  int            cur_seq;
  int            seq_next [MAX_EP] [N_VC];

  function automatic int pick_len();
    if (NET == NET_REQ) begin
      case ($urandom_range(
          2
      ))
        0:       return 1;
        1:       return 2;
        default: return 5;
      endcase
    end
    return ($urandom_range(1) == 0) ? 1 : 4;
  endfunction

  always @(posedge clk_i) begin
    if (!array_rst_ni) begin
      for (int v = 0; v < N_VC; v++) begin
        for (int d = 0; d < MAX_EP; d++) begin
          seq_next[d][v] = 0;
        end
      end
    end
    if (!rst_ni) begin
      link.valid <= 1'b0;
      active = 1'b0;
      for (int v = 0; v < N_VC; v++) begin
        credits[v] = jv_pkg::VC_DEPTH;
      end
    end else if (active_cols == COLS) begin
      for (int v = 0; v < N_VC; v++) begin
        credits[v] = credits[v] + int'(link.credit[v]);
      end

      // Own link: cycle of the head on the wire
      if (link.valid && link.head) begin
        head_sent[NET][id_i] = cycle;
      end

      // Saturation: tiles issue reads, banks answer from their queue
      if (saturation && !active && id_i < int'(NODES)) begin
        if (NET == NET_REQ && sat_issue && sat_outstanding(id_i) < SAT_OUTSTANDING) begin
          active   = 1'b1;
          cur_dst  = $urandom_range(NODES - 1);
          cur_dest = dest_of(NET, cur_dst, NODES);
          cur_vc   = int'(jv_pkg::req_vc(cur_dest));
          cur_len  = 1;
          cur_idx  = 0;
          cur_seq  = sat_next_seq[id_i] % 65536;
          sat_next_seq[id_i]++;
          if (sat_bank_of[id_i].exists(cur_seq)) begin
            $fatal(1, "tile %0d: read tag %0d reused while outstanding", id_i, cur_seq);
          end
          sat_bank_of[id_i][cur_seq]   = cur_dst;
          sat_issued_at[id_i][cur_seq] = cycle;
        end else if (NET == NET_RSP && bank_queue[id_i].size() > 0 &&
                     bank_queue[id_i][0].ready <= cycle && bank_next_start[id_i] <= cycle) begin
          sat_req_t request;
          request = bank_queue[id_i].pop_front();
          active   = 1'b1;
          cur_dst  = request.tile;
          cur_dest = dest_of(NET, cur_dst, NODES);
          cur_vc   = (credits[1] > credits[0]) ? 1 : 0;
          cur_len  = SAT_RSP_FLITS;
          cur_idx  = 0;
          cur_seq  = request.seq;
          bank_next_start[id_i] = cycle + SAT_SERVICE;
        end
      end

      // Next packet
      if (!active && cmd_count[NET][id_i] > 0 && $urandom_range(99) >= cmd_gap[NET][id_i]) begin
        active = 1'b1;
        cur_dst = (cmd_dst[NET][id_i] >= 0) ? cmd_dst[NET][id_i] :
            $urandom_range(dest_count(NET, NODES) - 1);
        while (!pair_exists(NET, id_i, cur_dst, NODES)) begin
          cur_dst = $urandom_range(dest_count(NET, NODES) - 1);
        end
        cur_dest = dest_of(NET, cur_dst, NODES);
        if (NET == NET_REQ) begin
          cur_vc = int'(jv_pkg::req_vc(cur_dest));
        end else begin
          cur_vc = (cmd_vc[NET][id_i] >= 0) ? cmd_vc[NET][id_i] : $urandom_range(1);
        end
        cur_len = (cmd_len[NET][id_i] > 0) ? cmd_len[NET][id_i] : pick_len();
        cur_idx = 0;
        cur_seq = seq_next[cur_dst][cur_vc];
        seq_next[cur_dst][cur_vc]++;
        cmd_count[NET][id_i]--;
      end

      // One flit per cycle, in packet order
      link.valid <= 1'b0;
      if (active && credits[cur_vc] > 0) begin
        tag_t tag;
        tag.src = 8'(id_i);
        tag.vc  = 1'(cur_vc);
        tag.seq = 16'(cur_seq);
        tag.idx = 3'(cur_idx);
        tag.len = 3'(cur_len);
        tag.dst = 6'(cur_dest);
        link.valid   <= 1'b1;
        link.vc      <= 1'(cur_vc);
        link.head    <= (cur_idx == 0);
        link.tail    <= (cur_idx == cur_len - 1);
        link.dst     <= cur_dest;
        link.payload <= PAYLOAD_W'(make_payload(tag));
        credits[cur_vc]--;
        cur_idx++;
        if (cur_idx == cur_len) begin
          active = 1'b0;
          sent[NET][id_i][cur_dst]++;
        end
      end
    end else begin
      link.valid <= 1'b0;
    end
  end

endmodule
