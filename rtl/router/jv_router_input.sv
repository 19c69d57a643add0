// ============================================================================
// jv_router_input.sv : Router input port with two VC buffers
// ============================================================================

module jv_router_input
  import jv_router_pkg::*;
#(
    parameter  int unsigned MESH_COLS = 4,
    parameter  int unsigned MESH_ROWS = 4,
    parameter  int unsigned X         = 0,
    parameter  int unsigned Y         = 0,
    parameter  int unsigned PAYLOAD_W = jv_pkg::REQ_PL_W,
    localparam int unsigned N_VC      = jv_pkg::N_VC
) (
    input logic clk_i,
    input logic rst_ni,

    // Link from the upstream sender
    input  logic                          link_valid_i,
    input  logic                          link_vc_i,
    input  logic                          link_head_i,
    input  logic                          link_tail_i,
    input  jv_pkg::dest_t                 link_dst_i,
    input  logic          [PAYLOAD_W-1:0] link_payload_i,
    output logic          [     N_VC-1:0] link_credit_o,

    // Front flit of each VC, to the allocator
    output logic [N_VC-1:0]             cand_valid_o,
    output logic [N_VC-1:0]             cand_head_o,
    output logic [N_VC-1:0]             cand_tail_o,
    output logic [N_VC-1:0][PORT_W-1:0] cand_port_o,

    // Allocation result, at most one VC per cycle
    input logic grant_i,
    input logic grant_vc_i,

    // Switch register, read by the crossbar in the second cycle
    output logic                          switch_head_o,
    output logic                          switch_tail_o,
    output jv_pkg::dest_t                 switch_dst_o,
    output logic          [PAYLOAD_W-1:0] switch_payload_o
);

  typedef struct packed {
    logic                 head;
    logic                 tail;
    jv_pkg::dest_t        dst;
    logic [PAYLOAD_W-1:0] payload;
  } flit_t;

  localparam int unsigned FLIT_W = $bits(flit_t);

  localparam logic [jv_pkg::MAX_NODES-1:0][PORT_W-1:0] ROUTE = route_table(
      MESH_COLS, MESH_ROWS, X, Y
  );

  flit_t                        link_flit;
  flit_t                        cand         [N_VC];
  flit_t                        buffer_flit  [N_VC];
  logic  [N_VC-1:0]             buffer_valid;
  logic  [N_VC-1:0]             link_hit;
  logic  [N_VC-1:0]             take;
  logic  [N_VC-1:0]             push;
  logic  [N_VC-1:0]             pop;
  logic  [N_VC-1:0][PORT_W-1:0] route_q;
  logic  [N_VC-1:0]             credit_q;
  flit_t                        switch_q;

  assign link_flit = '{
          head: link_head_i,
          tail: link_tail_i,
          dst: link_dst_i,
          payload: link_payload_i
      };

  // ==========================================================================
  // VC buffers, bypassed when empty
  // ==========================================================================
  for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
    localparam logic VC_ID = 1'(vc);

    assign link_hit[vc] = link_valid_i && (link_vc_i == VC_ID);
    assign take[vc]     = grant_i && (grant_vc_i == VC_ID);
    assign pop[vc]      = take[vc] && buffer_valid[vc];
    assign push[vc]     = link_hit[vc] && !(take[vc] && !buffer_valid[vc]);

    // Credits guarantee space, so push_ready_o and count_o are not needed
    /* verilator lint_off PINCONNECTEMPTY */
    jv_fifo #(
        .WIDTH(FLIT_W),
        .DEPTH(jv_pkg::VC_DEPTH)
    ) u_buffer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push[vc]),
        .push_ready_o(),
        .push_data_i (link_flit),
        .pop_valid_o (buffer_valid[vc]),
        .pop_ready_i (pop[vc]),
        .pop_data_o  (buffer_flit[vc]),
        .count_o     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign cand[vc]         = buffer_valid[vc] ? buffer_flit[vc] : link_flit;
    assign cand_valid_o[vc] = buffer_valid[vc] || link_hit[vc];
    assign cand_head_o[vc]  = cand[vc].head;
    assign cand_tail_o[vc]  = cand[vc].tail;

    // Route compute: heads look up the table, body flits follow the head
    assign cand_port_o[vc]  = cand[vc].head ? ROUTE[cand[vc].dst.node] : route_q[vc];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        route_q[vc] <= PORT_LOCAL;
      end else if (take[vc] && cand[vc].head) begin
        route_q[vc] <= ROUTE[cand[vc].dst.node];
      end
    end
  end

  // ==========================================================================
  // Credit return, one per flit that leaves
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= take;
    end
  end

  assign link_credit_o = credit_q;

  // ==========================================================================
  // Switch register
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (grant_i) begin
      switch_q <= cand[grant_vc_i];
    end
  end

  assign switch_head_o    = switch_q.head;
  assign switch_tail_o    = switch_q.tail;
  assign switch_dst_o     = switch_q.dst;
  assign switch_payload_o = switch_q.payload;

endmodule
