// ============================================================================
// jv_router_input.sv : Router input port with two VC buffers
// ============================================================================

module jv_router_input
  import jv_router_pkg::*;
#(
    parameter  int unsigned MESH_COLS = 4,
    parameter  int unsigned MESH_ROWS = 4,
    parameter  int unsigned PAYLOAD_W = jv_pkg::REQ_PL_W,
    parameter  int unsigned DEPTH     = LINK_DEPTH,
    localparam int unsigned N_VC      = jv_pkg::N_VC
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [jv_pkg::COORD_W-1:0] x_i,
    input logic [jv_pkg::COORD_W-1:0] y_i,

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

    // Flit granted in the cycle before, read by the crossbar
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

  localparam int unsigned N_SLOTS = N_VC * DEPTH;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  localparam place_t [jv_pkg::MAX_NODES-1:0] PLACE = place_table(MESH_COLS, MESH_ROWS);

  flit_t                         link_flit;
  flit_t                         slot_q    [N_SLOTS];
  logic  [N_VC-1:0][ SLOT_W-1:0] wr_ptr_q;
  logic  [N_VC-1:0][ SLOT_W-1:0] rd_ptr_q;
  logic  [N_VC-1:0][COUNT_W-1:0] count_q;
  logic  [N_VC-1:0]              link_hit;
  logic  [N_VC-1:0]              take;
  logic  [N_VC-1:0][ PORT_W-1:0] route_q;
  logic  [N_VC-1:0]              credit_q;

  assign link_flit = '{
          head: link_head_i,
          tail: link_tail_i,
          dst: link_dst_i,
          payload: link_payload_i
      };

  function automatic logic [SLOT_W-1:0] next_slot(logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  // ==========================================================================
  // VC buffers
  // ==========================================================================
  // Every flit is written to its VC buffer, also one granted on arrival. Only
  // head, tail and destination bypass an empty buffer for allocation, and
  // the payload is read from the slot in the cycle after the grant. The slot
  // is free from the grant on, but its credit reaches the sender one cycle
  // later and the next flit two cycles after that, so it is never
  // overwritten before the read.
  for (genvar vc = 0; vc < N_VC; vc++) begin : g_vc
    localparam logic VC_ID = 1'(vc);

    flit_t                      front;
    logic                       stored;
    logic  [jv_pkg::NODE_W-1:0] cand_node;

    assign link_hit[vc] = link_valid_i && (link_vc_i == VC_ID);
    assign take[vc]     = grant_i && (grant_vc_i == VC_ID);
    assign stored       = (count_q[vc] != '0);
    assign front        = slot_q[vc*DEPTH+int'(rd_ptr_q[vc])];

    // Only the header of the front slot is read here
    logic unused_front;

    assign unused_front = ^{front.payload, front.dst.ep};

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        wr_ptr_q[vc] <= '0;
        rd_ptr_q[vc] <= '0;
        count_q[vc]  <= '0;
      end else begin
        if (link_hit[vc]) begin
          wr_ptr_q[vc] <= next_slot(wr_ptr_q[vc]);
        end
        if (take[vc]) begin
          rd_ptr_q[vc] <= next_slot(rd_ptr_q[vc]);
        end
        if (link_hit[vc] && !take[vc]) begin
          count_q[vc] <= count_q[vc] + 1'b1;
        end else if (take[vc] && !link_hit[vc]) begin
          count_q[vc] <= count_q[vc] - 1'b1;
        end
      end
    end

    for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
      always_ff @(posedge clk_i) begin
        if (link_hit[vc] && (wr_ptr_q[vc] == SLOT_W'(slot))) begin
          slot_q[vc*DEPTH+slot] <= link_flit;
        end
      end
    end

    assign cand_valid_o[vc] = stored || link_hit[vc];
    assign cand_head_o[vc]  = stored ? front.head : link_head_i;
    assign cand_tail_o[vc]  = stored ? front.tail : link_tail_i;

    // Route compute: heads compare coordinates, body flits follow the head
    logic [PORT_W-1:0] head_port;

    assign cand_node       = stored ? front.dst.node : link_dst_i.node;
    assign head_port       = xy_port(PLACE[cand_node], x_i, y_i);
    assign cand_port_o[vc] = cand_head_o[vc] ? head_port : route_q[vc];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        route_q[vc] <= PORT_LOCAL;
      end else if (take[vc] && cand_head_o[vc]) begin
        route_q[vc] <= head_port;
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
  // Switch read
  // ==========================================================================
  // The slot of the grant is kept one-hot, so the read is an AND-OR over the
  // slots rather than a pointer multiplexer behind a VC multiplexer.
  logic  [N_SLOTS-1:0] switch_sel_q;
  flit_t               switch_flit;

  always_ff @(posedge clk_i) begin
    if (grant_i) begin
      for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
        switch_sel_q[slot] <= (slot == 32'(grant_vc_i) * DEPTH + 32'(rd_ptr_q[grant_vc_i]));
      end
    end
  end

  always_comb begin
    switch_flit = '0;
    for (int unsigned slot = 0; slot < N_SLOTS; slot++) begin
      switch_flit = switch_flit | (slot_q[slot] & {$bits(flit_t) {switch_sel_q[slot]}});
    end
  end

  assign switch_head_o    = switch_flit.head;
  assign switch_tail_o    = switch_flit.tail;
  assign switch_dst_o     = switch_flit.dst;
  assign switch_payload_o = switch_flit.payload;

endmodule
