// ============================================================================
// jv_mesh_stop.sv : Joins node endpoints to both routers
// ============================================================================

module jv_mesh_stop #(
    parameter bit          HAS_SYS   = 1'b0,
    parameter bit          HAS_SYNC  = 1'b0,
    // Flits the response router buffers per input VC
    parameter int unsigned RSP_DEPTH = jv_router_pkg::RSP_DEPTH
) (
    input logic clk_i,
    input logic rst_ni,

    // Node number strap
    input logic [jv_pkg::NODE_W-1:0] node_i,

    // Tile domain state, level
    input logic tile_rst_i,
    input logic tile_iso_i,

    // Router local ports
    jv_link_if.tx req_inject_o,
    jv_link_if.rx req_eject_i,
    jv_link_if.tx rsp_inject_o,
    jv_link_if.rx rsp_eject_i,

    // Tile
    jv_link_if.rx tile_req_i,
    jv_link_if.tx tile_rsp_o,

    // Bank
    jv_link_if.tx bank_req_o,
    jv_link_if.rx bank_rsp_i,

    // System port, node 0 only
    jv_link_if.rx sys_req_i,
    jv_link_if.tx sys_req_o,
    jv_link_if.rx sys_rsp_i,
    jv_link_if.tx sys_rsp_o,

    // Sync unit, last node only
    jv_link_if.tx sync_req_o,
    jv_link_if.rx sync_rsp_i
);

  import jv_pkg::*;

  localparam int unsigned REQ_W = REQ_PL_W;
  localparam int unsigned RSP_W = RSP_PL_W;

  // Endpoint slots of each side
  localparam int unsigned REQ_IN_TILE = 0;
  localparam int unsigned REQ_IN_SYS = 1;
  localparam int unsigned RSP_IN_BANK = 0;
  localparam int unsigned RSP_IN_SYS = 1;
  localparam int unsigned RSP_IN_SYNC = 2;
  localparam int unsigned REQ_OUT_BANK = 0;
  localparam int unsigned REQ_OUT_SYS = 1;
  localparam int unsigned REQ_OUT_SYNC = 2;
  localparam int unsigned RSP_OUT_TILE = 0;
  localparam int unsigned RSP_OUT_SYS = 1;

  localparam logic [1:0] REQ_IN_EN = {HAS_SYS, 1'b1};
  localparam logic [2:0] RSP_IN_EN = {HAS_SYNC, HAS_SYS, 1'b1};
  localparam logic [2:0] REQ_OUT_EN = {HAS_SYNC, HAS_SYS, 1'b1};
  localparam logic [1:0] RSP_OUT_EN = {HAS_SYS, 1'b1};
  localparam logic [2:0][1:0] REQ_OUT_ID = {EP_SYNC, EP_SYS, EP_BANK};

  // Requests use VC 1 only toward the system port (jv_pkg::req_vc), so each
  // request endpoint but the tile needs a buffer on one VC only. The system
  // port sends requests only to banks.
  localparam logic [1:0][N_VC-1:0] REQ_IN_VC_EN = {2'b01, 2'b11};
  localparam logic [2:0][N_VC-1:0] REQ_OUT_VC_EN = {2'b01, 2'b10, 2'b01};
  localparam logic [1:0][1:0] RSP_OUT_ID = {EP_SYS, EP_TILE};

  // Tile domain off: nothing is sent to it and no credit is given to it
  logic tile_off;

  assign tile_off = tile_rst_i || tile_iso_i;

  // ==========================================================================
  // Request injection: tile, system port
  // ==========================================================================
  logic  [      1:0]           req_in_valid;
  logic  [      1:0]           req_in_vc;
  logic  [      1:0]           req_in_head;
  logic  [      1:0]           req_in_tail;
  dest_t                       req_in_dst    [2];
  logic  [REQ_W-1:0]           req_in_payload[2];
  logic  [      1:0][N_VC-1:0] req_in_credit;

  assign req_in_valid[REQ_IN_TILE]   = tile_req_i.valid;
  assign req_in_vc[REQ_IN_TILE]      = tile_req_i.vc;
  assign req_in_head[REQ_IN_TILE]    = tile_req_i.head;
  assign req_in_tail[REQ_IN_TILE]    = tile_req_i.tail;
  assign req_in_dst[REQ_IN_TILE]     = tile_req_i.dst;
  assign req_in_payload[REQ_IN_TILE] = tile_req_i.payload;
  assign tile_req_i.credit           = req_in_credit[REQ_IN_TILE];

  assign req_in_valid[REQ_IN_SYS]    = sys_req_i.valid;
  assign req_in_vc[REQ_IN_SYS]       = sys_req_i.vc;
  assign req_in_head[REQ_IN_SYS]     = sys_req_i.head;
  assign req_in_tail[REQ_IN_SYS]     = sys_req_i.tail;
  assign req_in_dst[REQ_IN_SYS]      = sys_req_i.dst;
  assign req_in_payload[REQ_IN_SYS]  = sys_req_i.payload;
  assign sys_req_i.credit            = req_in_credit[REQ_IN_SYS];

  jv_stop_inject #(
      .N_EP     (2),
      .EP_EN    (REQ_IN_EN),
      .VC_EN    (REQ_IN_VC_EN),
      .PAYLOAD_W(REQ_W)
  ) u_req_inject (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ep_valid_i    (req_in_valid),
      .ep_vc_i       (req_in_vc),
      .ep_head_i     (req_in_head),
      .ep_tail_i     (req_in_tail),
      .ep_dst_i      (req_in_dst),
      .ep_payload_i  (req_in_payload),
      .ep_credit_o   (req_in_credit),
      .ep_off_i      ({1'b0, tile_off}),
      .ep_reset_i    ({1'b0, tile_rst_i}),
      .link_valid_o  (req_inject_o.valid),
      .link_vc_o     (req_inject_o.vc),
      .link_head_o   (req_inject_o.head),
      .link_tail_o   (req_inject_o.tail),
      .link_dst_o    (req_inject_o.dst),
      .link_payload_o(req_inject_o.payload),
      .link_credit_i (req_inject_o.credit)
  );

  // ==========================================================================
  // Response injection: bank, system port, sync unit
  // ==========================================================================
  logic  [      2:0]           rsp_in_valid;
  logic  [      2:0]           rsp_in_vc;
  logic  [      2:0]           rsp_in_head;
  logic  [      2:0]           rsp_in_tail;
  dest_t                       rsp_in_dst    [3];
  logic  [RSP_W-1:0]           rsp_in_payload[3];
  logic  [      2:0][N_VC-1:0] rsp_in_credit;

  assign rsp_in_valid[RSP_IN_BANK]   = bank_rsp_i.valid;
  assign rsp_in_vc[RSP_IN_BANK]      = bank_rsp_i.vc;
  assign rsp_in_head[RSP_IN_BANK]    = bank_rsp_i.head;
  assign rsp_in_tail[RSP_IN_BANK]    = bank_rsp_i.tail;
  assign rsp_in_dst[RSP_IN_BANK]     = bank_rsp_i.dst;
  assign rsp_in_payload[RSP_IN_BANK] = bank_rsp_i.payload;
  assign bank_rsp_i.credit           = rsp_in_credit[RSP_IN_BANK];

  assign rsp_in_valid[RSP_IN_SYS]    = sys_rsp_i.valid;
  assign rsp_in_vc[RSP_IN_SYS]       = sys_rsp_i.vc;
  assign rsp_in_head[RSP_IN_SYS]     = sys_rsp_i.head;
  assign rsp_in_tail[RSP_IN_SYS]     = sys_rsp_i.tail;
  assign rsp_in_dst[RSP_IN_SYS]      = sys_rsp_i.dst;
  assign rsp_in_payload[RSP_IN_SYS]  = sys_rsp_i.payload;
  assign sys_rsp_i.credit            = rsp_in_credit[RSP_IN_SYS];

  assign rsp_in_valid[RSP_IN_SYNC]   = sync_rsp_i.valid;
  assign rsp_in_vc[RSP_IN_SYNC]      = sync_rsp_i.vc;
  assign rsp_in_head[RSP_IN_SYNC]    = sync_rsp_i.head;
  assign rsp_in_tail[RSP_IN_SYNC]    = sync_rsp_i.tail;
  assign rsp_in_dst[RSP_IN_SYNC]     = sync_rsp_i.dst;
  assign rsp_in_payload[RSP_IN_SYNC] = sync_rsp_i.payload;
  assign sync_rsp_i.credit           = rsp_in_credit[RSP_IN_SYNC];

  jv_stop_inject #(
      .N_EP      (3),
      .EP_EN     (RSP_IN_EN),
      .PAYLOAD_W (RSP_W),
      .LINK_DEPTH(RSP_DEPTH)
  ) u_rsp_inject (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ep_valid_i    (rsp_in_valid),
      .ep_vc_i       (rsp_in_vc),
      .ep_head_i     (rsp_in_head),
      .ep_tail_i     (rsp_in_tail),
      .ep_dst_i      (rsp_in_dst),
      .ep_payload_i  (rsp_in_payload),
      .ep_credit_o   (rsp_in_credit),
      .ep_off_i      ('0),
      .ep_reset_i    ('0),
      .link_valid_o  (rsp_inject_o.valid),
      .link_vc_o     (rsp_inject_o.vc),
      .link_head_o   (rsp_inject_o.head),
      .link_tail_o   (rsp_inject_o.tail),
      .link_dst_o    (rsp_inject_o.dst),
      .link_payload_o(rsp_inject_o.payload),
      .link_credit_i (rsp_inject_o.credit)
  );

  // ==========================================================================
  // Request ejection: bank, system port, sync unit
  // ==========================================================================
  logic  [      2:0]           req_out_valid;
  logic  [      2:0]           req_out_vc;
  logic  [      2:0]           req_out_head;
  logic  [      2:0]           req_out_tail;
  dest_t                       req_out_dst    [3];
  logic  [REQ_W-1:0]           req_out_payload[3];
  logic  [      2:0][N_VC-1:0] req_out_credit;

  jv_stop_eject #(
      .N_EP     (3),
      .EP_EN    (REQ_OUT_EN),
      .EP_ID    (REQ_OUT_ID),
      .VC_EN    (REQ_OUT_VC_EN),
      .PAYLOAD_W(REQ_W)
  ) u_req_eject (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .node_i        (node_i),
      .link_valid_i  (req_eject_i.valid),
      .link_vc_i     (req_eject_i.vc),
      .link_head_i   (req_eject_i.head),
      .link_tail_i   (req_eject_i.tail),
      .link_dst_i    (req_eject_i.dst),
      .link_payload_i(req_eject_i.payload),
      .link_credit_o (req_eject_i.credit),
      .ep_valid_o    (req_out_valid),
      .ep_vc_o       (req_out_vc),
      .ep_head_o     (req_out_head),
      .ep_tail_o     (req_out_tail),
      .ep_dst_o      (req_out_dst),
      .ep_payload_o  (req_out_payload),
      .ep_credit_i   (req_out_credit),
      .ep_off_i      ('0),
      .ep_reset_i    ('0)
  );

  assign bank_req_o.valid             = req_out_valid[REQ_OUT_BANK];
  assign bank_req_o.vc                = req_out_vc[REQ_OUT_BANK];
  assign bank_req_o.head              = req_out_head[REQ_OUT_BANK];
  assign bank_req_o.tail              = req_out_tail[REQ_OUT_BANK];
  assign bank_req_o.dst               = req_out_dst[REQ_OUT_BANK];
  assign bank_req_o.payload           = req_out_payload[REQ_OUT_BANK];
  assign req_out_credit[REQ_OUT_BANK] = bank_req_o.credit;

  assign sys_req_o.valid              = req_out_valid[REQ_OUT_SYS];
  assign sys_req_o.vc                 = req_out_vc[REQ_OUT_SYS];
  assign sys_req_o.head               = req_out_head[REQ_OUT_SYS];
  assign sys_req_o.tail               = req_out_tail[REQ_OUT_SYS];
  assign sys_req_o.dst                = req_out_dst[REQ_OUT_SYS];
  assign sys_req_o.payload            = req_out_payload[REQ_OUT_SYS];
  assign req_out_credit[REQ_OUT_SYS]  = sys_req_o.credit;

  assign sync_req_o.valid             = req_out_valid[REQ_OUT_SYNC];
  assign sync_req_o.vc                = req_out_vc[REQ_OUT_SYNC];
  assign sync_req_o.head              = req_out_head[REQ_OUT_SYNC];
  assign sync_req_o.tail              = req_out_tail[REQ_OUT_SYNC];
  assign sync_req_o.dst               = req_out_dst[REQ_OUT_SYNC];
  assign sync_req_o.payload           = req_out_payload[REQ_OUT_SYNC];
  assign req_out_credit[REQ_OUT_SYNC] = sync_req_o.credit;

  // ==========================================================================
  // Response ejection: tile, system port
  // ==========================================================================
  logic  [      1:0]           rsp_out_valid;
  logic  [      1:0]           rsp_out_vc;
  logic  [      1:0]           rsp_out_head;
  logic  [      1:0]           rsp_out_tail;
  dest_t                       rsp_out_dst    [2];
  logic  [RSP_W-1:0]           rsp_out_payload[2];
  logic  [      1:0][N_VC-1:0] rsp_out_credit;

  jv_stop_eject #(
      .N_EP     (2),
      .EP_EN    (RSP_OUT_EN),
      .EP_ID    (RSP_OUT_ID),
      .PAYLOAD_W(RSP_W)
  ) u_rsp_eject (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .node_i        (node_i),
      .link_valid_i  (rsp_eject_i.valid),
      .link_vc_i     (rsp_eject_i.vc),
      .link_head_i   (rsp_eject_i.head),
      .link_tail_i   (rsp_eject_i.tail),
      .link_dst_i    (rsp_eject_i.dst),
      .link_payload_i(rsp_eject_i.payload),
      .link_credit_o (rsp_eject_i.credit),
      .ep_valid_o    (rsp_out_valid),
      .ep_vc_o       (rsp_out_vc),
      .ep_head_o     (rsp_out_head),
      .ep_tail_o     (rsp_out_tail),
      .ep_dst_o      (rsp_out_dst),
      .ep_payload_o  (rsp_out_payload),
      .ep_credit_i   (rsp_out_credit),
      .ep_off_i      ({1'b0, tile_off}),
      .ep_reset_i    ({1'b0, tile_rst_i})
  );

  assign tile_rsp_o.valid             = rsp_out_valid[RSP_OUT_TILE];
  assign tile_rsp_o.vc                = rsp_out_vc[RSP_OUT_TILE];
  assign tile_rsp_o.head              = rsp_out_head[RSP_OUT_TILE];
  assign tile_rsp_o.tail              = rsp_out_tail[RSP_OUT_TILE];
  assign tile_rsp_o.dst               = rsp_out_dst[RSP_OUT_TILE];
  assign tile_rsp_o.payload           = rsp_out_payload[RSP_OUT_TILE];
  assign rsp_out_credit[RSP_OUT_TILE] = tile_rsp_o.credit;

  assign sys_rsp_o.valid              = rsp_out_valid[RSP_OUT_SYS];
  assign sys_rsp_o.vc                 = rsp_out_vc[RSP_OUT_SYS];
  assign sys_rsp_o.head               = rsp_out_head[RSP_OUT_SYS];
  assign sys_rsp_o.tail               = rsp_out_tail[RSP_OUT_SYS];
  assign sys_rsp_o.dst                = rsp_out_dst[RSP_OUT_SYS];
  assign sys_rsp_o.payload            = rsp_out_payload[RSP_OUT_SYS];
  assign rsp_out_credit[RSP_OUT_SYS]  = sys_rsp_o.credit;

endmodule
