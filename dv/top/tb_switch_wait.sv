// ============================================================================
// tb_switch_wait.sv : Flit wait monitor at a router or stop
// ============================================================================

module tb_switch_wait
  import jv_pkg::*;
  import tb_wait_pkg::*;
#(
    parameter int unsigned                   N_IN      = 5,
    parameter int unsigned                   N_OUT     = 5,
    parameter int unsigned                   PAYLOAD_W = REQ_PL_W,
    parameter int                            KIND      = SITE_REQ_ROUTER,
    parameter logic [N_OUT-1:0][3:0]         DEPTH     = '0
) (
    input logic                              clk,
    input logic                              rst_n,
    input int                                node,

    input logic [N_IN-1:0]                   in_valid,
    input logic [N_IN-1:0]                   in_vc,
    input logic [N_IN-1:0]                   in_head,
    input logic [N_IN-1:0]                   in_tail,
    input logic [N_IN-1:0][DEST_W-1:0]       in_dst,
    input logic [N_IN-1:0][PAYLOAD_W-1:0]    in_payload,

    input logic [N_OUT-1:0]                  out_valid,
    input logic [N_OUT-1:0]                  out_vc,
    input logic [N_OUT-1:0]                  out_head,
    input logic [N_OUT-1:0]                  out_tail,
    input logic [N_OUT-1:0][DEST_W-1:0]      out_dst,
    input logic [N_OUT-1:0][PAYLOAD_W-1:0]   out_payload,
    input logic [N_OUT-1:0][N_VC-1:0]        out_credit,
    input logic [N_OUT-1:0]                  out_block
);

  localparam bit REQUESTS = (KIND == SITE_REQ_ROUTER || KIND == SITE_STOP_REQ);
  localparam int N_QUEUES = N_IN * N_VC;
  localparam int N_KEYS   = 1 << DEST_W;

  // Packed, because Verilator emits an unpacked struct once per
  // specialization of this module and the C++ then fails to compile
  typedef struct packed {
    logic                 head;
    logic                 tail;
    logic                 vc;
    logic [DEST_W-1:0]    dst;
    logic [PAYLOAD_W-1:0] payload;
    logic [3:0]           part;
    logic [63:0]          arrival;
  } flit_t;

  // ==========================================================================
  // Shadow state
  // ==========================================================================
  flit_t  buffer    [N_QUEUES][$];
  int     route     [N_IN][N_KEYS];
  int     packet_out[N_QUEUES];
  int     packet_vc [N_QUEUES];
  int     in_part   [N_QUEUES];
  int     owner     [N_OUT][N_VC];
  int     owner_part[N_OUT][N_VC];
  int     downstream[N_OUT][N_VC][$];
  int     depth     [N_OUT][N_VC];
  int     sent_part [N_OUT];
  bit     popped    [N_QUEUES];
  longint now;
  int     site;

  assign site = node * N_KINDS + KIND;

  function automatic int part_of(logic head, logic [DEST_W-1:0] dst, logic [PAYLOAD_W-1:0] payload,
                                 int queue);
    dest_t destination;
    destination = dest_t'(dst);
    if (REQUESTS) return head ? int'(payload[61:59]) : in_part[queue];
    if (destination.ep == EP_TILE) return tile_part[destination.node];
    return NO_PART;
  endfunction

  function automatic int part_value(logic [3:0] part);
    return part == 4'hF ? NO_PART : int'(part);
  endfunction

  function automatic bit has_other(int port, int vc);
    foreach (downstream[port][vc][i]) begin
      if (downstream[port][vc][i] != watched_part) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Cause of one cycle of waiting for the front flit of a queue
  function automatic cause_e wait_cause(int queue, flit_t flit);
    int     port;
    bit     open;
    bit     other_hold;
    bit     other_credit;
    port = flit.head ? route[queue / N_VC][flit.dst] : packet_out[queue];
    if (port < 0) return WAIT_NO_ROUTE;
    if (out_block[port]) return WAIT_SEQUENCE;
    if (out_valid[port]) return sent_part[port] == watched_part ? WAIT_OWN : WAIT_OTHER_LINK;
    open         = 1'b0;
    other_hold   = 1'b0;
    other_credit = 1'b0;
    for (int vc = 0; vc < N_VC; vc++) begin
      bit usable;
      usable = flit.head ? (!REQUESTS || vc == int'(flit.vc)) : vc == packet_vc[queue];
      if (usable) begin
        if (flit.head && owner[port][vc] >= 0) begin
          if (owner_part[port][vc] != watched_part) other_hold = 1'b1;
        end else if (downstream[port][vc].size() >= depth[port][vc]) begin
          if (has_other(port, vc)) other_credit = 1'b1;
        end else begin
          open = 1'b1;
        end
      end
    end
    if (open) return WAIT_FREE;
    if (other_hold) return WAIT_OTHER_HOLD;
    if (other_credit) return WAIT_OTHER_CREDIT;
    return WAIT_OWN;
  endfunction

  // Input queue whose front flit left on an output
  function automatic int match(int port);
    int loose_pick;
    loose_pick = -1;
    if (!out_head[port]) begin
      int queue;
      queue = owner[port][out_vc[port]];
      if (queue >= 0 && !popped[queue] && buffer[queue].size() != 0
          && !buffer[queue][0].head && buffer[queue][0].dst == out_dst[port]) begin
        return queue;
      end
      return -1;
    end
    for (int queue = 0; queue < N_QUEUES; queue++) begin
      if (!popped[queue] && buffer[queue].size() != 0 && buffer[queue][0].head
          && buffer[queue][0].dst == out_dst[port]) begin
        if (buffer[queue][0].payload == out_payload[port]) return queue;
        if (loose_pick < 0) loose_pick = queue;
      end
    end
    if (loose_pick >= 0) loose++;
    return loose_pick;
  endfunction

  // ==========================================================================
  // Arrivals, departures, credits and waits
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      now = 0;
      for (int q = 0; q < N_QUEUES; q++) begin
        buffer[q].delete();
        packet_out[q] = -1;
        packet_vc[q]  = 0;
        in_part[q]    = NO_PART;
      end
      for (int i = 0; i < int'(N_IN); i++) begin
        for (int k = 0; k < N_KEYS; k++) route[i][k] = -1;
      end
      for (int o = 0; o < int'(N_OUT); o++) begin
        sent_part[o] = NO_PART;
        for (int vc = 0; vc < N_VC; vc++) begin
          owner[o][vc] = -1;
          owner_part[o][vc] = NO_PART;
          downstream[o][vc].delete();
          depth[o][vc] = int'(DEPTH[o]);
        end
      end
    end else if (active) begin
      now++;

      // Arrivals
      for (int i = 0; i < int'(N_IN); i++) begin
        for (int vc = 0; vc < N_VC; vc++) popped[i*N_VC+vc] = 1'b0;
        if (in_valid[i]) begin
          flit_t flit;
          int    queue;
          queue        = i * N_VC + int'(in_vc[i]);
          flit.head    = in_head[i];
          flit.tail    = in_tail[i];
          flit.vc      = in_vc[i];
          flit.dst     = in_dst[i];
          flit.payload = in_payload[i];
          flit.part    = 4'(part_of(in_head[i], in_dst[i], in_payload[i], queue));
          flit.arrival = 64'(now);
          if (REQUESTS && in_head[i]) in_part[queue] = part_value(flit.part);
          buffer[queue].push_back(flit);
        end
      end

      // Departures, matched to the front of an input queue
      for (int o = 0; o < int'(N_OUT); o++) begin
        sent_part[o] = NO_PART;
        if (out_valid[o]) begin
          int    queue;
          flit_t flit;
          queue = match(o);
          if (queue < 0) begin
            unmatched++;
            if (unmatched <= 8) begin
              $display("tb_switch_wait: %s output %0d: flit to %h matches no input",
                       site_name(site), o, out_dst[o]);
            end
          end else begin
            flit = buffer[queue].pop_front();
            popped[queue] = 1'b1;
            sent_part[o]  = part_value(flit.part);
            if (int'(now - longint'(flit.arrival)) < min_delay[KIND]) begin
              min_delay[KIND] = int'(now - longint'(flit.arrival));
            end
            if (flit.head) begin
              route[queue / N_VC][flit.dst] = o;
              packet_out[queue] = o;
              packet_vc[queue]  = int'(out_vc[o]);
              owner[o][out_vc[o]] = flit.tail ? -1 : queue;
              owner_part[o][out_vc[o]] = part_value(flit.part);
            end else if (flit.tail) begin
              owner[o][out_vc[o]] = -1;
            end
            if (flit.tail) packet_out[queue] = -1;
            downstream[o][out_vc[o]].push_back(part_value(flit.part));
            if (downstream[o][out_vc[o]].size() > depth[o][out_vc[o]]) begin
              depth[o][out_vc[o]] = downstream[o][out_vc[o]].size();
            end
          end
        end
      end

      // Credits returned by the receivers
      for (int o = 0; o < int'(N_OUT); o++) begin
        for (int vc = 0; vc < N_VC; vc++) begin
          if (out_credit[o][vc]) begin
            if (downstream[o][vc].size() == 0) stray_credits++;
            else void'(downstream[o][vc].pop_front());
          end
        end
      end

      // Waits of the watched partition
      if (enable) begin
        for (int q = 0; q < N_QUEUES; q++) begin
          if (!popped[q] && buffer[q].size() != 0 && part_value(buffer[q][0].part) == watched_part
              && now - longint'(buffer[q][0].arrival) >= longint'(min_delay[KIND])) begin
            count(site, wait_cause(q, buffer[q][0]));
          end
        end
      end
    end
  end

endmodule
