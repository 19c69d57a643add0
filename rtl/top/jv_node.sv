// ============================================================================
// jv_node.sv : Mesh node with routers, stop, bank and tile
// ============================================================================

module jv_node #(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4,
    parameter bit          HAS_SYS   = 1'b0,
    parameter bit          HAS_SYNC  = 1'b0
) (
    input  logic          clk_i,
    input  logic          rst_ni,

    // Position straps
    input  logic [jv_pkg::COORD_W-1:0] x_i,
    input  logic [jv_pkg::COORD_W-1:0] y_i,

    // Request network neighbours
    jv_link_if.rx         req_north_i,
    jv_link_if.tx         req_north_o,
    jv_link_if.rx         req_south_i,
    jv_link_if.tx         req_south_o,
    jv_link_if.rx         req_east_i,
    jv_link_if.tx         req_east_o,
    jv_link_if.rx         req_west_i,
    jv_link_if.tx         req_west_o,

    // Response network neighbours
    jv_link_if.rx         rsp_north_i,
    jv_link_if.tx         rsp_north_o,
    jv_link_if.rx         rsp_south_i,
    jv_link_if.tx         rsp_south_o,
    jv_link_if.rx         rsp_east_i,
    jv_link_if.tx         rsp_east_o,
    jv_link_if.rx         rsp_west_i,
    jv_link_if.tx         rsp_west_o,

    // System port endpoint, node 0 only
    jv_link_if.rx         sys_req_i,
    jv_link_if.tx         sys_req_o,
    jv_link_if.rx         sys_rsp_i,
    jv_link_if.tx         sys_rsp_o,

    // Sync unit endpoint, last node only
    jv_link_if.tx         sync_req_o,
    jv_link_if.rx         sync_rsp_i,

    // Partition controller sideband
    jv_tile_ctrl_if.node  tile_ctrl,
    jv_bank_ctrl_if.bank  bank_ctrl,

    input  logic          irq_ext_i
);

  import jv_pkg::*;

  // The system port sits at the first node and the sync unit at the last, so
  // those two classes drop their routers' ports off the mesh edge. A plain
  // node keeps all five, because it can be placed at any position.
  localparam logic [jv_router_pkg::N_PORTS-1:0] ROUTER_PORTS =
      HAS_SYS  ? jv_router_pkg::PORTS_FIRST :
      HAS_SYNC ? jv_router_pkg::PORTS_LAST  : jv_router_pkg::PORTS_ALL;

  logic [NODE_W-1:0] node_number;

  assign node_number = NODE_W'(y_i) * NODE_W'(MESH_COLS) + NODE_W'(x_i);

  // ==========================================================================
  // Node-internal links
  // ==========================================================================
  jv_link_if #(.PAYLOAD_W(REQ_PL_W)) req_local_in ();
  jv_link_if #(.PAYLOAD_W(REQ_PL_W)) req_local_out ();
  jv_link_if #(.PAYLOAD_W(RSP_PL_W)) rsp_local_in ();
  jv_link_if #(.PAYLOAD_W(RSP_PL_W)) rsp_local_out ();

  jv_link_if #(.PAYLOAD_W(REQ_PL_W)) tile_req ();
  jv_link_if #(.PAYLOAD_W(REQ_PL_W)) tile_req_raw ();
  jv_link_if #(.PAYLOAD_W(RSP_PL_W)) tile_rsp ();
  jv_link_if #(.PAYLOAD_W(RSP_PL_W)) tile_rsp_raw ();

  jv_link_if #(.PAYLOAD_W(REQ_PL_W)) bank_req ();
  jv_link_if #(.PAYLOAD_W(RSP_PL_W)) bank_rsp ();

  jv_tile_ctrl_if                    tile_ctrl_raw ();

  // ==========================================================================
  // Routers
  // ==========================================================================
  jv_router #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS),
      .PORT_EN  (ROUTER_PORTS),
      .PAYLOAD_W(REQ_PL_W)
  ) u_req_router (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .x_i    (x_i),
      .y_i    (y_i),
      .local_i(req_local_in),
      .local_o(req_local_out),
      .north_i(req_north_i),
      .north_o(req_north_o),
      .south_i(req_south_i),
      .south_o(req_south_o),
      .east_i (req_east_i),
      .east_o (req_east_o),
      .west_i (req_west_i),
      .west_o (req_west_o)
  );

  jv_router #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS),
      .PORT_EN  (ROUTER_PORTS),
      .PAYLOAD_W(RSP_PL_W),
      .RESPONSE (1'b1)
  ) u_rsp_router (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .x_i    (x_i),
      .y_i    (y_i),
      .local_i(rsp_local_in),
      .local_o(rsp_local_out),
      .north_i(rsp_north_i),
      .north_o(rsp_north_o),
      .south_i(rsp_south_i),
      .south_o(rsp_south_o),
      .east_i (rsp_east_i),
      .east_o (rsp_east_o),
      .west_i (rsp_west_i),
      .west_o (rsp_west_o)
  );

  // ==========================================================================
  // Mesh stop
  // ==========================================================================
  // A clock-gated tile cannot take a flit or return a credit, so the stop
  // treats it as isolated.
  logic tile_off;

  assign tile_off = tile_ctrl.iso || !tile_ctrl.clk_en;

  jv_mesh_stop #(
      .HAS_SYS (HAS_SYS),
      .HAS_SYNC(HAS_SYNC)
  ) u_stop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .node_i      (node_number),
      .tile_rst_i  (tile_ctrl.rst),
      .tile_iso_i  (tile_off),
      .req_inject_o(req_local_in),
      .req_eject_i (req_local_out),
      .rsp_inject_o(rsp_local_in),
      .rsp_eject_i (rsp_local_out),
      .tile_req_i  (tile_req),
      .tile_rsp_o  (tile_rsp),
      .bank_req_o  (bank_req),
      .bank_rsp_i  (bank_rsp),
      .sys_req_i   (sys_req_i),
      .sys_req_o   (sys_req_o),
      .sys_rsp_i   (sys_rsp_i),
      .sys_rsp_o   (sys_rsp_o),
      .sync_req_o  (sync_req_o),
      .sync_rsp_i  (sync_rsp_i)
  );

  // ==========================================================================
  // Shared-memory bank
  // ==========================================================================
  jv_smem_bank u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .node_i (node_number),
      .req_in (bank_req),
      .rsp_out(bank_rsp),
      .ctrl   (bank_ctrl)
  );

  // ==========================================================================
  // Tile power domain: clock gate, reset and isolation
  // ==========================================================================
  logic tile_clk;
  logic tile_rst_n;
  logic tile_iso;

  jv_clock_gate u_tile_cg (
      .clk_i    (clk_i),
      .en_i     (tile_ctrl.clk_en),
      .test_en_i(1'b0),
      .clk_o    (tile_clk)
  );

  assign tile_rst_n = rst_ni && !tile_ctrl.rst;
  assign tile_iso   = tile_ctrl.iso;

  // Requests leaving the tile
  jv_iso #(
      .WIDTH(1)
  ) u_iso_req_valid (
      .iso_i (tile_iso),
      .data_i(tile_req_raw.valid),
      .data_o(tile_req.valid)
  );

  assign tile_req.vc          = tile_req_raw.vc;
  assign tile_req.head        = tile_req_raw.head;
  assign tile_req.tail        = tile_req_raw.tail;
  assign tile_req.dst         = tile_req_raw.dst;
  assign tile_req.payload     = tile_req_raw.payload;
  assign tile_req_raw.credit  = tile_req.credit;

  // Response credits leaving the tile
  jv_iso #(
      .WIDTH(N_VC)
  ) u_iso_rsp_credit (
      .iso_i (tile_iso),
      .data_i(tile_rsp_raw.credit),
      .data_o(tile_rsp.credit)
  );

  assign tile_rsp_raw.valid   = tile_rsp.valid;
  assign tile_rsp_raw.vc      = tile_rsp.vc;
  assign tile_rsp_raw.head    = tile_rsp.head;
  assign tile_rsp_raw.tail    = tile_rsp.tail;
  assign tile_rsp_raw.dst     = tile_rsp.dst;
  assign tile_rsp_raw.payload = tile_rsp.payload;

  // Sideband into the tile
  assign tile_ctrl_raw.cfg      = tile_ctrl.cfg;
  assign tile_ctrl_raw.quiesce  = tile_ctrl.quiesce;
  assign tile_ctrl_raw.halt     = tile_ctrl.halt;
  assign tile_ctrl_raw.start    = tile_ctrl.start;
  assign tile_ctrl_raw.start_pc = tile_ctrl.start_pc;
  assign tile_ctrl_raw.clk_en   = tile_ctrl.clk_en;
  assign tile_ctrl_raw.iso      = tile_ctrl.iso;
  assign tile_ctrl_raw.rst      = tile_ctrl.rst;

  // Sideband out of the tile
  jv_iso #(
      .WIDTH(EPOCH_W + 2)
  ) u_iso_ctrl (
      .iso_i (tile_iso),
      .data_i({tile_ctrl_raw.ack_epoch, tile_ctrl_raw.quiesced, tile_ctrl_raw.stopped}),
      .data_o({tile_ctrl.ack_epoch, tile_ctrl.quiesced, tile_ctrl.stopped})
  );

  // ==========================================================================
  // Tile
  // ==========================================================================
  jv_tile #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS)
  ) u_tile (
      .clk_i    (tile_clk),
      .rst_ni   (tile_rst_n),
      .node_i   (node_number),
      .req_out  (tile_req_raw),
      .rsp_in   (tile_rsp_raw),
      .ctrl     (tile_ctrl_raw),
      .irq_ext_i(irq_ext_i)
  );

endmodule
