// ============================================================================
// tb_link_src.sv : Credit-obeying packet source for one router input
// ============================================================================

module tb_link_src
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
    jv_link_if.tx link,

    // Traffic settings
    input  int packet_limit,
    input  int gap_percent,
    input  int target_port,
    input  int target_percent,
    input  int min_len,
    input  int max_len,
    input  int vc_mask,
    output bit done_o,
    output bit credits_home_o
);

  localparam int unsigned N_VC = jv_pkg::N_VC;
  localparam int unsigned N_NODES = MESH_COLS * MESH_ROWS;

  // Outputs reachable from this input under XY routing
  function automatic bit legal_out(int unsigned out);
    case (PORT)
      PORT_LOCAL: return 1'b1;
      PORT_WEST:  return out != PORT_WEST;
      PORT_EAST:  return out != PORT_EAST;
      PORT_NORTH: return (out == PORT_SOUTH) || (out == PORT_LOCAL);
      PORT_SOUTH: return (out == PORT_NORTH) || (out == PORT_LOCAL);
      default:    return 1'b0;
    endcase
  endfunction

  function automatic bit out_exists(int unsigned out);
    for (int unsigned node = 0; node < N_NODES; node++) begin
      if (xy_route(MESH_COLS, X, Y, node) == port_e'(out)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned pick_node(int unsigned out);
    int unsigned node;
    do begin
      node = $urandom_range(N_NODES - 1);
    end while (xy_route(
        MESH_COLS, X, Y, node
    ) != port_e'(out));
    return node;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  int            credits     [N_VC];
  bit            active      [N_VC];
  int unsigned   cur_out     [N_VC];
  jv_pkg::dest_t cur_dst     [N_VC];
  int unsigned   cur_len     [N_VC];
  int unsigned   cur_idx     [N_VC];
  int unsigned   cur_seq     [N_VC];
  int unsigned   seq_next    [N_VC] [N_PORTS];
  int            sent_packets[N_VC] [N_PORTS];
  int            started;
  int            sent_flits;

  function automatic int unsigned choose_out();
    int unsigned out;
    if (target_port >= 0 && legal_out(
            target_port
        ) && out_exists(
            target_port
        ) && ($urandom_range(
            99
        ) < target_percent)) begin
      return target_port;
    end
    if (target_percent >= 100) begin
      return N_PORTS;
    end
    do begin
      out = $urandom_range(N_PORTS - 1);
    end while (!(legal_out(
        out
    ) && out_exists(
        out
    )));
    return out;
  endfunction

  always_comb begin
    credits_home_o = 1'b1;
    for (int v = 0; v < N_VC; v++) begin
      if (credits[v] != LINK_DEPTH) begin
        credits_home_o = 1'b0;
      end
    end
  end

  // Done when every packet is out, or when this input cannot reach the target
  always_comb begin
    done_o = (started >= packet_limit) ||
             ((target_percent >= 100) && !(target_port >= 0 && legal_out(target_port) &&
        out_exists(target_port)));
    for (int v = 0; v < N_VC; v++) begin
      if (active[v]) begin
        done_o = 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      link.valid <= 1'b0;
      started    <= 0;
      sent_flits <= 0;
      for (int v = 0; v < N_VC; v++) begin
        credits[v] = LINK_DEPTH;
        active[v]  = 1'b0;
        for (int o = 0; o < N_PORTS; o++) begin
          seq_next[v][o]     = 0;
          sent_packets[v][o] = 0;
        end
      end
    end else begin
      int first;
      bit sent;
      for (int v = 0; v < N_VC; v++) begin
        credits[v] = credits[v] + int'(link.credit[v]);
      end
      link.valid <= 1'b0;
      sent = 1'b0;

      // Open new packets on idle VCs
      for (int v = 0; v < N_VC; v++) begin
        if (!active[v] && vc_mask[v] && started < packet_limit && $urandom_range(
                99
            ) >= gap_percent) begin
          int unsigned out;
          out = choose_out();
          if (out < N_PORTS) begin
            active[v]       = 1'b1;
            cur_out[v]      = out;
            cur_dst[v].node = jv_pkg::NODE_W'(pick_node(out));
            cur_dst[v].ep   = jv_pkg::ep_e'($urandom_range(3));
            cur_len[v]      = $urandom_range(max_len, min_len);
            cur_idx[v]      = 0;
            cur_seq[v]      = seq_next[v][out];
            seq_next[v][out]++;
            started++;
          end
        end
      end

      // One flit per cycle, VC picked at random among those with a credit
      first = $urandom_range(N_VC - 1);
      for (int k = 0; k < N_VC; k++) begin
        int v;
        v = (first + k) % N_VC;
        if (!sent && active[v] && credits[v] > 0 && $urandom_range(99) >= gap_percent) begin
          tag_t tag;
          tag.src = 8'(PORT);
          tag.vc  = 1'(v);
          tag.seq = 16'(cur_seq[v]);
          tag.idx = 3'(cur_idx[v]);
          tag.len = 3'(cur_len[v]);
          tag.dst = 6'(cur_dst[v]);
          link.valid   <= 1'b1;
          link.vc      <= 1'(v);
          link.head    <= (cur_idx[v] == 0);
          link.tail    <= (cur_idx[v] == cur_len[v] - 1);
          link.dst     <= cur_dst[v];
          link.payload <= PAYLOAD_W'(make_payload(tag));
          credits[v]--;
          sent = 1'b1;
          sent_flits <= sent_flits + 1;
          cur_idx[v]++;
          if (cur_idx[v] == cur_len[v]) begin
            active[v] = 1'b0;
            sent_packets[v][cur_out[v]]++;
          end
        end
      end
    end
  end

endmodule
