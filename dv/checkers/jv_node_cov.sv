// ============================================================================
// jv_node_cov.sv : Reconfiguration and gate window cover points
// ============================================================================

module jv_node_cov
  import jv_pkg::*;
#(
    parameter int unsigned MESH_COLS = 4
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [COORD_W-1:0] x_i,
    input logic [COORD_W-1:0] y_i,

    // Tile sideband as the node receives it
    input tile_cfg_t cfg,
    input logic      quiesce,
    input logic      clk_en,
    input logic      iso,
    input logic      rst,

    // Response flits entering the node: north, south, east, west, system
    // port and synchronization unit
    input logic  [5:0] rsp_valid,
    input logic  [5:0] rsp_head,
    input dest_t [5:0] rsp_dst
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Cycles after quiesce in which the controller ignores the quiesced report
  localparam int unsigned ROUND_TRIP = 6;
  localparam int unsigned OFFSET_W = $clog2(ROUND_TRIP + 1);

  dest_t tile_dest;
  logic  rsp_here;

  assign tile_dest = '{node: node_id(x_i, y_i, MESH_COLS), ep: EP_TILE};

  always_comb begin
    rsp_here = 1'b0;
    for (int l = 0; l < 6; l++) begin
      if (rsp_valid[l] && rsp_head[l] && rsp_dst[l] == tile_dest) begin
        rsp_here = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Reconfiguration kinds
  // ==========================================================================
  tile_cfg_t cfg_q;
  logic      quiesce_q;
  logic      clk_en_q;
  logic      rst_q;
  epoch_t    quiesce_epoch_q;
  logic      quiesce_rise;
  logic      gate;

  assign quiesce_rise = quiesce && !quiesce_q;
  assign gate         = clk_en_q && !clk_en;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q           <= '0;
      quiesce_q       <= 1'b0;
      clk_en_q        <= 1'b1;
      rst_q           <= 1'b0;
      quiesce_epoch_q <= '0;
    end else begin
      cfg_q     <= cfg;
      quiesce_q <= quiesce;
      clk_en_q  <= clk_en;
      rst_q     <= rst;
      if (quiesce_rise) begin
        quiesce_epoch_q <= cfg.epoch;
      end
    end
  end

  c_reconf_move :
  cover property (cfg.part.valid && cfg_q.part.valid && cfg.part.part != cfg_q.part.part);
  c_reconf_clock_gate :
  cover property (gate);
  c_reconf_tile_reset :
  cover property (rst && !rst_q && !iso);

  // A host abort ends the drain in the same way
  c_reconf_drain_timeout :
  cover property (quiesce_q && !quiesce && cfg.epoch == quiesce_epoch_q);

  // ==========================================================================
  // Gate handshake against responses
  // ==========================================================================
  // The window of a clock gate runs from quiesce to the clock stop. A
  // response in one of the first ROUND_TRIP cycles is one the controller
  // cannot yet see in the quiesced report, and later ones arrive while the
  // drain waits.
  logic [OFFSET_W-1:0] since_q;
  logic [OFFSET_W-1:0] offset;
  logic [ROUND_TRIP:0] seen_q;

  assign offset = quiesce_rise ? '0 : since_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_q <= '0;
      seen_q  <= '0;
    end else begin
      if (quiesce_rise) begin
        since_q <= OFFSET_W'(1);
      end else if (quiesce && since_q != OFFSET_W'(ROUND_TRIP)) begin
        since_q <= since_q + 1'b1;
      end
      if (!quiesce || quiesce_rise) begin
        seen_q <= '0;
      end
      if (quiesce && clk_en && rsp_here) begin
        seen_q[offset] <= 1'b1;
      end
    end
  end

  c_gate_rsp_cycle_0 :
  cover property (gate && quiesce && seen_q[0]);
  c_gate_rsp_cycle_1 :
  cover property (gate && quiesce && seen_q[1]);
  c_gate_rsp_cycle_2 :
  cover property (gate && quiesce && seen_q[2]);
  c_gate_rsp_cycle_3 :
  cover property (gate && quiesce && seen_q[3]);
  c_gate_rsp_cycle_4 :
  cover property (gate && quiesce && seen_q[4]);
  c_gate_rsp_cycle_5 :
  cover property (gate && quiesce && seen_q[5]);
  c_gate_rsp_drain :
  cover property (gate && quiesce && seen_q[ROUND_TRIP]);

endmodule

bind jv_node jv_node_cov #(
    .MESH_COLS(MESH_COLS)
) u_node_cov (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .x_i(x_i),
    .y_i(y_i),
    .cfg(tile_ctrl.cfg),
    .quiesce(tile_ctrl.quiesce),
    .clk_en(tile_ctrl.clk_en),
    .iso(tile_ctrl.iso),
    .rst(tile_ctrl.rst),
    .rsp_valid({
      sync_rsp_i.valid,
      sys_rsp_i.valid,
      rsp_west_i.valid,
      rsp_east_i.valid,
      rsp_south_i.valid,
      rsp_north_i.valid
    }),
    .rsp_head({
      sync_rsp_i.head,
      sys_rsp_i.head,
      rsp_west_i.head,
      rsp_east_i.head,
      rsp_south_i.head,
      rsp_north_i.head
    }),
    .rsp_dst({
      sync_rsp_i.dst,
      sys_rsp_i.dst,
      rsp_west_i.dst,
      rsp_east_i.dst,
      rsp_south_i.dst,
      rsp_north_i.dst
    })
);
