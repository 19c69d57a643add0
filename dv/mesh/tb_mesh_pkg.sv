// ============================================================================
// tb_mesh_pkg.sv : Endpoint numbering, commands and scoreboard for tb_mesh
// ============================================================================

package tb_mesh_pkg;

  localparam int NET_REQ = 0;
  localparam int NET_RSP = 1;
  localparam int MAX_EP = jv_pkg::MAX_NODES + 2;

  // ==========================================================================
  // Endpoint numbering per network
  // ==========================================================================
  // Request sources: tile n is n, the system port is N. Request
  // destinations: bank n is n, the system port N, the sync unit N+1.
  // Response sources: bank n, system port N, sync unit N+1. Response
  // destinations: tile n, system port N.
  function automatic int source_count(int net, int nodes);
    return (net == NET_REQ) ? nodes + 1 : nodes + 2;
  endfunction

  function automatic int dest_count(int net, int nodes);
    return (net == NET_REQ) ? nodes + 2 : nodes + 1;
  endfunction

  function automatic jv_pkg::dest_t dest_of(int net, int id, int nodes);
    jv_pkg::dest_t dst;
    if (id < nodes) begin
      dst.node = jv_pkg::NODE_W'(id);
      dst.ep   = (net == NET_REQ) ? jv_pkg::EP_BANK : jv_pkg::EP_TILE;
    end else if (id == nodes) begin
      dst.node = '0;
      dst.ep   = jv_pkg::EP_SYS;
    end else begin
      dst.node = jv_pkg::NODE_W'(nodes - 1);
      dst.ep   = jv_pkg::EP_SYNC;
    end
    return dst;
  endfunction

  // The system port sends requests to banks and the sync unit only, so the
  // stop has no VC 1 buffer for it
  function automatic bit pair_exists(int net, int src, int dst, int nodes);
    return !((net == NET_REQ) && (src == nodes) && (dst == nodes));
  endfunction

  function automatic int source_node(int id, int nodes);
    if (id < nodes) return id;
    if (id == nodes) return 0;
    return nodes - 1;
  endfunction

  function automatic int dest_node(int id, int nodes);
    return source_node(id, nodes);
  endfunction

  // ==========================================================================
  // Shared state
  // ==========================================================================
  // Only the bench instance whose column count matches active_cols runs.
  int active_cols;
  longint cycle;

  // Source commands
  int cmd_count[2][MAX_EP];
  int cmd_dst[2][MAX_EP];
  int cmd_len[2][MAX_EP];
  int cmd_gap[2][MAX_EP];
  int cmd_vc[2][MAX_EP];

  // Sink settings
  int sink_delay[2][MAX_EP];
  bit sink_hold[2][MAX_EP];

  // Scoreboard
  int sent[2][MAX_EP][MAX_EP];
  int received[2][MAX_EP][MAX_EP];
  longint head_sent[2][MAX_EP];
  longint head_arrived[2][MAX_EP];
  int flits_in[2][MAX_EP];
  longint first_flit[2][MAX_EP];
  longint last_flit[2][MAX_EP];

  // ==========================================================================
  // Saturation traffic
  // ==========================================================================
  // Every tile keeps SAT_OUTSTANDING reads in flight to random banks. A bank
  // queues SAT_BANK_QUEUE request headers and holds its input credits while
  // the queue is full. It starts a 4-flit response at most every
  // SAT_SERVICE cycles, SAT_BANK_LATENCY cycles after taking the request.
  localparam int SAT_OUTSTANDING  = 16;
  localparam int SAT_BANK_QUEUE   = 16;
  localparam int SAT_BANK_LATENCY = 2;
  localparam int SAT_SERVICE      = 4;
  localparam int SAT_RSP_FLITS    = 4;

  typedef struct {
    int     tile;
    int     seq;
    longint ready;
  } sat_req_t;

  bit       saturation;
  bit       sat_issue;
  bit       sat_window;
  sat_req_t bank_queue      [MAX_EP][$];
  longint   bank_next_start [MAX_EP];
  int       sat_next_seq    [MAX_EP];
  int       sat_bank_of     [MAX_EP][int];
  longint   sat_issued_at   [MAX_EP][int];
  longint   sat_flits;
  longint   sat_answers;
  longint   sat_round_trip;
  longint   sat_occupancy;

  function automatic int sat_outstanding(int tile);
    return sat_bank_of[tile].size();
  endfunction

  function automatic void clear_counts();
    for (int net = 0; net < 2; net++) begin
      for (int a = 0; a < MAX_EP; a++) begin
        cmd_count[net][a]  = 0;
        cmd_dst[net][a]    = -1;
        cmd_len[net][a]    = 0;
        cmd_gap[net][a]    = 0;
        cmd_vc[net][a]     = -1;
        sink_delay[net][a] = 0;
        sink_hold[net][a]  = 1'b0;
        flits_in[net][a]   = 0;
        first_flit[net][a] = -1;
        last_flit[net][a]  = -1;
        if (net == NET_REQ) begin
          bank_queue[a].delete();
          bank_next_start[a] = 0;
          sat_next_seq[a]    = 0;
          sat_bank_of[a].delete();
          sat_issued_at[a].delete();
        end
        for (int b = 0; b < MAX_EP; b++) begin
          sent[net][a][b]     = 0;
          received[net][a][b] = 0;
        end
      end
    end
    saturation     = 1'b0;
    sat_issue      = 1'b0;
    sat_window     = 1'b0;
    sat_flits      = 0;
    sat_answers    = 0;
    sat_round_trip = 0;
    sat_occupancy  = 0;
  endfunction

endpackage
