// ============================================================================
// tb_vc_mon.sv : Request VC monitors and AXI write stall
// ============================================================================

package tb_vc_pkg;

  localparam int unsigned MAX_NODES = 16;
  localparam int unsigned N_PHASES  = 4;

  typedef enum int {
    LINK_STOP_INJECT,
    LINK_SYS_IN,
    LINK_SYS_OUT,
    N_LINKS
  } link_e;

  // ==========================================================================
  // Links, per link kind, node and VC
  // ==========================================================================
  int unsigned occupancy    [N_LINKS][MAX_NODES][2];
  int unsigned full_streak  [N_LINKS][MAX_NODES][2];
  int unsigned open_streak  [N_LINKS][MAX_NODES][2];
  int unsigned heads        [N_LINKS][MAX_NODES][2];
  int unsigned read_heads   [N_LINKS][MAX_NODES][2];
  int unsigned line_heads   [N_LINKS][MAX_NODES];
  int unsigned passing_heads[N_LINKS][MAX_NODES][2];
  logic [39:0] watch_line = '1;

  // ==========================================================================
  // NI requester ports, per node
  // ==========================================================================
  int unsigned     phase = 0;
  int unsigned     vlsu_reads    [MAX_NODES][N_PHASES];
  longint unsigned vlsu_sum      [MAX_NODES][N_PHASES];
  int unsigned     vlsu_max      [MAX_NODES][N_PHASES];
  int unsigned     vlsu_min      [MAX_NODES][N_PHASES];
  int unsigned     vlsu_no_credit[MAX_NODES][N_PHASES];
  int unsigned     vlsu_presented[MAX_NODES][N_PHASES];
  int unsigned     lsu_taken     [MAX_NODES][N_PHASES];
  int unsigned     lsu_refused   [MAX_NODES][N_PHASES];
  int unsigned     vlsu_in_fetch [MAX_NODES][N_PHASES];
  int unsigned     tile_vc1_max  [MAX_NODES][N_PHASES];
  int unsigned     tile_vc1      [MAX_NODES];
  int unsigned     fetch_open    [MAX_NODES];
  int unsigned     fetch_longest [MAX_NODES][N_PHASES];
  int unsigned     fetch_refused [MAX_NODES][N_PHASES];

  // ==========================================================================
  // Write stall
  // ==========================================================================
  bit write_stall   = 1'b0;
  bit write_stalled = 1'b0;

  // ==========================================================================
  // Phases
  // ==========================================================================
  function automatic void clear_phase(int unsigned which);
    for (int n = 0; n < MAX_NODES; n++) begin
      vlsu_reads[n][which]     = 0;
      vlsu_sum[n][which]       = 0;
      vlsu_max[n][which]       = 0;
      vlsu_min[n][which]       = '1;
      vlsu_no_credit[n][which] = 0;
      vlsu_presented[n][which] = 0;
      lsu_taken[n][which]      = 0;
      lsu_refused[n][which]    = 0;
      vlsu_in_fetch[n][which]  = 0;
      tile_vc1_max[n][which]   = 0;
      fetch_longest[n][which]  = 0;
      fetch_refused[n][which]  = 0;
    end
  endfunction

endpackage

// ============================================================================
// Link monitor
// ============================================================================
// Occupancy counts flits sent on a VC whose credit has not come back, so it
// equals the receiver's buffer fill. An open packet has sent its head and not
// yet its tail.
module tb_vc_link_mon #(
    parameter int unsigned PAYLOAD_W = jv_pkg::REQ_PL_W,
    parameter int          LINK      = 0
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [jv_pkg::NODE_W-1:0]     node_i,
    input logic                          valid,
    input logic                          vc,
    input logic                          head,
    input logic                          tail,
    input logic [PAYLOAD_W-1:0]          payload,
    input logic [jv_pkg::N_VC-1:0]       credit
);
  import tb_vc_pkg::*;

  localparam int unsigned ADDR_LO = 8;
  localparam int unsigned ADDR_HI = 47;

  int unsigned node;
  bit          open_vc[2];

  assign node = int'(node_i);

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int v = 0; v < 2; v++) begin
        occupancy[LINK][node][v]   = 0;
        full_streak[LINK][node][v] = 0;
        open_streak[LINK][node][v] = 0;
        open_vc[v]                 = 1'b0;
      end
    end else begin
      for (int v = 0; v < 2; v++) begin
        if (credit[v] && occupancy[LINK][node][v] != 0) occupancy[LINK][node][v]--;
      end

      if (valid) begin
        occupancy[LINK][node][vc]++;
        if (head) begin
          heads[LINK][node][vc]++;
          if (open_vc[!vc]) passing_heads[LINK][node][vc]++;
          if (jv_pkg::op_e'(payload[4:0]) == jv_pkg::OP_READ) read_heads[LINK][node][vc]++;
          if ({payload[ADDR_HI:ADDR_LO+6], 6'd0} == watch_line) line_heads[LINK][node]++;
        end
        open_vc[vc] = !tail;
      end

      for (int v = 0; v < 2; v++) begin
        if (occupancy[LINK][node][v] >= jv_pkg::VC_DEPTH) full_streak[LINK][node][v]++;
        else full_streak[LINK][node][v] = 0;
        if (open_vc[v]) open_streak[LINK][node][v]++;
        else open_streak[LINK][node][v] = 0;
      end
    end
  end

endmodule

// ============================================================================
// NI requester monitor
// ============================================================================
// VLSU read latency runs from the first cycle a read is presented to its last
// beat, so cycles the NI refuses it count. Each read is put in the phase that
// was set when it was presented.
module tb_vc_ni_mon (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic [jv_pkg::NODE_W-1:0] node_i,

    input logic                      vlsu_req_valid,
    input logic                      vlsu_req_ready,
    input jv_pkg::op_e               vlsu_req_op,
    input logic                      vlsu_rsp_valid,
    input logic                      vlsu_rsp_ready,
    input logic                      vlsu_rsp_last,

    input logic                      lsu_req_valid,
    input logic                      lsu_req_ready,

    input logic                      icache_req_valid,
    input logic                      icache_req_ready,
    input logic                      icache_rsp_valid,
    input logic                      icache_rsp_ready,
    input logic                      icache_rsp_last,

    input logic                      tx_valid,
    input logic                      tx_vc,
    input logic [jv_pkg::N_VC-1:0]   tx_credit
);
  import tb_vc_pkg::*;

  typedef struct {
    longint unsigned presented;
    int unsigned     phase;
    bit              read;
    bit              no_credit;
  } pending_t;

  int unsigned     node;
  longint unsigned now;
  bit              waiting;
  longint unsigned waiting_since;
  pending_t        pending[$];

  assign node = int'(node_i);

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting          = 1'b0;
      tile_vc1[node]   = 0;
      fetch_open[node] = 0;
      pending.delete();
    end else begin
      now++;

      // Own VC 1 credits on the link into the stop
      if (tx_credit[1] && tile_vc1[node] != 0) tile_vc1[node]--;
      if (tx_valid && tx_vc) tile_vc1[node]++;
      if (tile_vc1[node] > tile_vc1_max[node][phase]) tile_vc1_max[node][phase] = tile_vc1[node];

      // Instruction fetches in flight
      if (icache_rsp_valid && icache_rsp_ready && icache_rsp_last && fetch_open[node] != 0) begin
        fetch_open[node]--;
      end
      if (icache_req_valid && icache_req_ready) fetch_open[node]++;
      if (icache_req_valid && !icache_req_ready) fetch_refused[node][phase]++;

      // Scalar requests
      if (lsu_req_valid && lsu_req_ready) lsu_taken[node][phase]++;
      if (lsu_req_valid && !lsu_req_ready) lsu_refused[node][phase]++;

      // VLSU requests in issue order
      if (vlsu_req_valid && !waiting) begin
        waiting       = 1'b1;
        waiting_since = now;
        vlsu_presented[node][phase]++;
      end
      if (vlsu_req_valid && vlsu_req_ready) begin
        pending.push_back('{presented: waiting_since, phase: phase,
                            read: vlsu_req_op == jv_pkg::OP_READ,
                            no_credit: tile_vc1[node] >= jv_pkg::VC_DEPTH});
        waiting = 1'b0;
      end
      if (vlsu_rsp_valid && vlsu_rsp_ready && vlsu_rsp_last && pending.size() != 0) begin
        pending_t    done;
        int unsigned spent;
        done  = pending.pop_front();
        spent = int'(now - done.presented);
        if (done.read) begin
          vlsu_reads[node][done.phase]++;
          vlsu_sum[node][done.phase] += spent;
          if (spent > vlsu_max[node][done.phase]) vlsu_max[node][done.phase] = spent;
          if (spent < vlsu_min[node][done.phase]) vlsu_min[node][done.phase] = spent;
          if (done.no_credit) vlsu_no_credit[node][done.phase]++;
          if (fetch_open[node] != 0) vlsu_in_fetch[node][done.phase]++;
        end
      end
    end
  end

  // Longest run of cycles with a fetch in flight, per phase
  int unsigned fetch_run;

  always @(posedge clk_i) begin
    if (!rst_ni || fetch_open[node] == 0) begin
      fetch_run = 0;
    end else begin
      fetch_run++;
      if (fetch_run > fetch_longest[node][phase]) fetch_longest[node][phase] = fetch_run;
    end
  end

endmodule

// ============================================================================
// AXI write stall
// ============================================================================
// AWREADY and WREADY of the DRAM model are held low while write_stall is set.
// Reads keep running, so tiles still fetch code and poll DRAM.
module tb_vc_write_stall;
  import tb_vc_pkg::*;

  initial begin
    forever begin
      wait (write_stall);
      @(negedge tb_array.clk);
      force tb_array.u_dram.awready = 1'b0;
      force tb_array.u_dram.wready = 1'b0;
      write_stalled = 1'b1;
      wait (!write_stall);
      @(negedge tb_array.clk);
      release tb_array.u_dram.awready;
      release tb_array.u_dram.wready;
      write_stalled = 1'b0;
    end
  end

endmodule

// ============================================================================
// Binds
// ============================================================================
bind jv_mesh_stop tb_vc_link_mon #(
    .LINK(tb_vc_pkg::LINK_STOP_INJECT)
) u_vc_inject_mon (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .node_i (node_i),
    .valid  (req_inject_o.valid),
    .vc     (req_inject_o.vc),
    .head   (req_inject_o.head),
    .tail   (req_inject_o.tail),
    .payload(req_inject_o.payload),
    .credit (req_inject_o.credit)
);

bind jv_sys_port tb_vc_link_mon #(
    .LINK(tb_vc_pkg::LINK_SYS_IN)
) u_vc_sys_in_mon (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .node_i ('0),
    .valid  (req_in.valid),
    .vc     (req_in.vc),
    .head   (req_in.head),
    .tail   (req_in.tail),
    .payload(req_in.payload),
    .credit (req_in.credit)
);

bind jv_sys_port tb_vc_link_mon #(
    .LINK(tb_vc_pkg::LINK_SYS_OUT)
) u_vc_sys_out_mon (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .node_i ('0),
    .valid  (req_out.valid),
    .vc     (req_out.vc),
    .head   (req_out.head),
    .tail   (req_out.tail),
    .payload(req_out.payload),
    .credit (req_out.credit)
);

bind jv_ni tb_vc_ni_mon u_vc_ni_mon (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .node_i          (node_i),
    .vlsu_req_valid  (vlsu.req_valid),
    .vlsu_req_ready  (vlsu.req_ready),
    .vlsu_req_op     (vlsu.req_op),
    .vlsu_rsp_valid  (vlsu.rsp_valid),
    .vlsu_rsp_ready  (vlsu.rsp_ready),
    .vlsu_rsp_last   (vlsu.rsp_last),
    .lsu_req_valid   (lsu.req_valid),
    .lsu_req_ready   (lsu.req_ready),
    .icache_req_valid(icache.req_valid),
    .icache_req_ready(icache.req_ready),
    .icache_rsp_valid(icache.rsp_valid),
    .icache_rsp_ready(icache.rsp_ready),
    .icache_rsp_last (icache.rsp_last),
    .tx_valid        (req_out.valid),
    .tx_vc           (req_out.vc),
    .tx_credit       (req_out.credit)
);

bind tb_array tb_vc_write_stall u_vc_write_stall ();
