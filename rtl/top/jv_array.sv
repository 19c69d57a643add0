// ============================================================================
// jv_array.sv : Julier-VPU array top level
// ============================================================================

module jv_array #(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4,
    localparam int unsigned N_TILES  = MESH_COLS * MESH_ROWS
) (
    input  logic                         clk,
    input  logic                         rst_ni,

    // AXI4 manager to DRAM
    output logic                         m_axi_awvalid,
    input  logic                         m_axi_awready,
    output logic [jv_pkg::AXI_ID_W-1:0]  m_axi_awid,
    output logic [jv_pkg::AXI_AW-1:0]    m_axi_awaddr,
    output logic [7:0]                   m_axi_awlen,
    output logic [2:0]                   m_axi_awsize,
    output logic [1:0]                   m_axi_awburst,
    output logic [3:0]                   m_axi_awcache,
    output logic [2:0]                   m_axi_awprot,
    output logic                         m_axi_wvalid,
    input  logic                         m_axi_wready,
    output logic [jv_pkg::AXI_DW-1:0]    m_axi_wdata,
    output logic [jv_pkg::AXI_DW/8-1:0]  m_axi_wstrb,
    output logic                         m_axi_wlast,
    input  logic                         m_axi_bvalid,
    output logic                         m_axi_bready,
    input  logic [jv_pkg::AXI_ID_W-1:0]  m_axi_bid,
    input  logic [1:0]                   m_axi_bresp,
    output logic                         m_axi_arvalid,
    input  logic                         m_axi_arready,
    output logic [jv_pkg::AXI_ID_W-1:0]  m_axi_arid,
    output logic [jv_pkg::AXI_AW-1:0]    m_axi_araddr,
    output logic [7:0]                   m_axi_arlen,
    output logic [2:0]                   m_axi_arsize,
    output logic [1:0]                   m_axi_arburst,
    output logic [3:0]                   m_axi_arcache,
    output logic [2:0]                   m_axi_arprot,
    input  logic                         m_axi_rvalid,
    output logic                         m_axi_rready,
    input  logic [jv_pkg::AXI_ID_W-1:0]  m_axi_rid,
    input  logic [jv_pkg::AXI_DW-1:0]    m_axi_rdata,
    input  logic [1:0]                   m_axi_rresp,
    input  logic                         m_axi_rlast,

    // AXI4-Lite subordinate for the host
    input  logic                         s_axil_awvalid,
    output logic                         s_axil_awready,
    input  logic [jv_pkg::AXIL_AW-1:0]   s_axil_awaddr,
    input  logic [2:0]                   s_axil_awprot,
    input  logic                         s_axil_wvalid,
    output logic                         s_axil_wready,
    input  logic [jv_pkg::AXIL_DW-1:0]   s_axil_wdata,
    input  logic [jv_pkg::AXIL_DW/8-1:0] s_axil_wstrb,
    output logic                         s_axil_bvalid,
    input  logic                         s_axil_bready,
    output logic [1:0]                   s_axil_bresp,
    input  logic                         s_axil_arvalid,
    output logic                         s_axil_arready,
    input  logic [jv_pkg::AXIL_AW-1:0]   s_axil_araddr,
    input  logic [2:0]                   s_axil_arprot,
    output logic                         s_axil_rvalid,
    input  logic                         s_axil_rready,
    output logic [jv_pkg::AXIL_DW-1:0]   s_axil_rdata,
    output logic [1:0]                   s_axil_rresp,

    // Tile power switches
    output logic [N_TILES-1:0]           tile_pwr_req_o,
    input  logic [N_TILES-1:0]           tile_pwr_ack_i,

    output logic                         irq_o
);

  import jv_pkg::*;

  localparam int unsigned N_DIRS   = 4;
  localparam int unsigned DIR_N    = 0;
  localparam int unsigned DIR_S    = 1;
  localparam int unsigned DIR_E    = 2;
  localparam int unsigned DIR_W    = 3;
  localparam int unsigned N_LINKS  = N_TILES * N_DIRS;
  localparam int unsigned SYS_NODE  = 0;
  localparam int unsigned SYNC_NODE = N_TILES - 1;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_n;

  jv_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ==========================================================================
  // Mesh links
  // ==========================================================================
  // Entry n*4+d is the output of node n toward direction d. Entries from
  // N_LINKS on are idle inputs for the mesh edge.
  jv_link_if #(.PAYLOAD_W(REQ_PL_W)) req_link [2*N_LINKS] ();
  jv_link_if #(.PAYLOAD_W(RSP_PL_W)) rsp_link [2*N_LINKS] ();

  function automatic int unsigned in_link(int unsigned node, int unsigned dir);
    int unsigned x;
    int unsigned y;
    x = node % MESH_COLS;
    y = node / MESH_COLS;
    case (dir)
      DIR_N:   return (y > 0) ? (node - MESH_COLS) * N_DIRS + DIR_S : N_LINKS + node * N_DIRS + dir;
      DIR_S:   return (y < MESH_ROWS - 1) ? (node + MESH_COLS) * N_DIRS + DIR_N
                                          : N_LINKS + node * N_DIRS + dir;
      DIR_E:   return (x < MESH_COLS - 1) ? (node + 1) * N_DIRS + DIR_W
                                          : N_LINKS + node * N_DIRS + dir;
      default: return (x > 0) ? (node - 1) * N_DIRS + DIR_E : N_LINKS + node * N_DIRS + dir;
    endcase
  endfunction

  function automatic bit at_edge(int unsigned node, int unsigned dir);
    return in_link(node, dir) >= N_LINKS;
  endfunction

  for (genvar l = 0; l < N_LINKS; l++) begin : g_edge
    if (at_edge(l / N_DIRS, l % N_DIRS)) begin : g_tie
      // Nothing leaves the mesh under XY routing; no credit comes back
      assign req_link[l].credit = '0;
      assign rsp_link[l].credit = '0;

      assign req_link[N_LINKS+l].valid   = 1'b0;
      assign req_link[N_LINKS+l].vc      = 1'b0;
      assign req_link[N_LINKS+l].head    = 1'b0;
      assign req_link[N_LINKS+l].tail    = 1'b0;
      assign req_link[N_LINKS+l].dst     = '0;
      assign req_link[N_LINKS+l].payload = '0;
      assign rsp_link[N_LINKS+l].valid   = 1'b0;
      assign rsp_link[N_LINKS+l].vc      = 1'b0;
      assign rsp_link[N_LINKS+l].head    = 1'b0;
      assign rsp_link[N_LINKS+l].tail    = 1'b0;
      assign rsp_link[N_LINKS+l].dst     = '0;
      assign rsp_link[N_LINKS+l].payload = '0;
    end
  end

  // ==========================================================================
  // Endpoint links of the system port and the sync unit, one set per node
  // ==========================================================================
  // Only the system node and the sync node use theirs. The others are idle.
  jv_link_if #(.PAYLOAD_W(REQ_PL_W)) sys_req_in [N_TILES] ();
  jv_link_if #(.PAYLOAD_W(RSP_PL_W)) sys_rsp_out [N_TILES] ();
  jv_link_if #(.PAYLOAD_W(REQ_PL_W)) sys_req_out [N_TILES] ();
  jv_link_if #(.PAYLOAD_W(RSP_PL_W)) sys_rsp_in [N_TILES] ();
  jv_link_if #(.PAYLOAD_W(REQ_PL_W)) sync_req_in [N_TILES] ();
  jv_link_if #(.PAYLOAD_W(RSP_PL_W)) sync_rsp_out [N_TILES] ();

  if (SYS_NODE == SYNC_NODE) begin : g_one_node
    $error("jv_array: the system port and the sync unit need separate nodes");
  end

  // jv_node removes the routers' edge ports of its system and sync classes
  // on the assumption that these nodes sit at the first and last corner
  if (SYS_NODE != 0 || SYNC_NODE != N_TILES - 1) begin : g_corner_classes
    $error("jv_array: the system node must be node 0 and the sync node the last");
  end

  // ==========================================================================
  // Partition controller sideband
  // ==========================================================================
  jv_tile_ctrl_if tile_ctrl [N_TILES] ();
  jv_bank_ctrl_if bank_ctrl [N_TILES] ();
  jv_sys_ctrl_if  sys_ctrl ();
  jv_sync_ctrl_if sync_ctrl ();
  jv_reg_if       part_reg ();
  logic [1:0]     part_irq;

  // ==========================================================================
  // Sync unit host registers and interrupts
  // ==========================================================================
  jv_reg_if           mbox_reg ();
  logic               mbox_irq;
  logic [N_TILES-1:0] irq_ext;

  // ==========================================================================
  // Nodes
  // ==========================================================================
  for (genvar n = 0; n < N_TILES; n++) begin : g_node
    if (n != SYS_NODE) begin : g_no_sys
      assign sys_req_out[n].valid   = 1'b0;
      assign sys_req_out[n].vc      = 1'b0;
      assign sys_req_out[n].head    = 1'b0;
      assign sys_req_out[n].tail    = 1'b0;
      assign sys_req_out[n].dst     = '0;
      assign sys_req_out[n].payload = '0;
      assign sys_rsp_out[n].valid   = 1'b0;
      assign sys_rsp_out[n].vc      = 1'b0;
      assign sys_rsp_out[n].head    = 1'b0;
      assign sys_rsp_out[n].tail    = 1'b0;
      assign sys_rsp_out[n].dst     = '0;
      assign sys_rsp_out[n].payload = '0;
      assign sys_req_in[n].credit   = '0;
      assign sys_rsp_in[n].credit   = '0;
    end

    if (n != SYNC_NODE) begin : g_no_sync
      assign sync_rsp_out[n].valid   = 1'b0;
      assign sync_rsp_out[n].vc      = 1'b0;
      assign sync_rsp_out[n].head    = 1'b0;
      assign sync_rsp_out[n].tail    = 1'b0;
      assign sync_rsp_out[n].dst     = '0;
      assign sync_rsp_out[n].payload = '0;
      assign sync_req_in[n].credit   = '0;
    end

    jv_node #(
        .MESH_COLS(MESH_COLS),
        .MESH_ROWS(MESH_ROWS),
        .HAS_SYS  (n == SYS_NODE),
        .HAS_SYNC (n == SYNC_NODE)
    ) u_node (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .x_i        (COORD_W'(n % MESH_COLS)),
        .y_i        (COORD_W'(n / MESH_COLS)),
        .req_north_i(req_link[in_link(n, DIR_N)]),
        .req_north_o(req_link[n*N_DIRS+DIR_N]),
        .req_south_i(req_link[in_link(n, DIR_S)]),
        .req_south_o(req_link[n*N_DIRS+DIR_S]),
        .req_east_i (req_link[in_link(n, DIR_E)]),
        .req_east_o (req_link[n*N_DIRS+DIR_E]),
        .req_west_i (req_link[in_link(n, DIR_W)]),
        .req_west_o (req_link[n*N_DIRS+DIR_W]),
        .rsp_north_i(rsp_link[in_link(n, DIR_N)]),
        .rsp_north_o(rsp_link[n*N_DIRS+DIR_N]),
        .rsp_south_i(rsp_link[in_link(n, DIR_S)]),
        .rsp_south_o(rsp_link[n*N_DIRS+DIR_S]),
        .rsp_east_i (rsp_link[in_link(n, DIR_E)]),
        .rsp_east_o (rsp_link[n*N_DIRS+DIR_E]),
        .rsp_west_i (rsp_link[in_link(n, DIR_W)]),
        .rsp_west_o (rsp_link[n*N_DIRS+DIR_W]),
        .sys_req_i  (sys_req_out[n]),
        .sys_req_o  (sys_req_in[n]),
        .sys_rsp_i  (sys_rsp_out[n]),
        .sys_rsp_o  (sys_rsp_in[n]),
        .sync_req_o (sync_req_in[n]),
        .sync_rsp_i (sync_rsp_out[n]),
        .tile_ctrl  (tile_ctrl[n]),
        .bank_ctrl  (bank_ctrl[n]),
        .irq_ext_i  (irq_ext[n])
    );
  end

  // ==========================================================================
  // System port
  // ==========================================================================
  jv_sys_port #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS)
  ) u_sys_port (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_in        (sys_req_in[SYS_NODE]),
      .rsp_out       (sys_rsp_out[SYS_NODE]),
      .req_out       (sys_req_out[SYS_NODE]),
      .rsp_in        (sys_rsp_in[SYS_NODE]),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .part_reg      (part_reg),
      .mbox_reg      (mbox_reg),
      .ctrl          (sys_ctrl),
      .part_irq_i    (part_irq),
      .mbox_irq_i    (mbox_irq),
      .irq_o         (irq_o)
  );

  // ==========================================================================
  // Partition controller
  // ==========================================================================
  jv_part_ctrl #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS)
  ) u_part_ctrl (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .tile_ctrl     (tile_ctrl),
      .bank_ctrl     (bank_ctrl),
      .sys_ctrl      (sys_ctrl),
      .sync_ctrl     (sync_ctrl),
      .reg_bus       (part_reg),
      .tile_pwr_req_o(tile_pwr_req_o),
      .tile_pwr_ack_i(tile_pwr_ack_i),
      .irq_o         (part_irq)
  );

  // ==========================================================================
  // Synchronization unit
  // ==========================================================================
  jv_sync #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS)
  ) u_sync (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .req_in    (sync_req_in[SYNC_NODE]),
      .rsp_out   (sync_rsp_out[SYNC_NODE]),
      .ctrl      (sync_ctrl),
      .host_reg  (mbox_reg),
      .irq_ext_o (irq_ext),
      .ring_irq_o(mbox_irq)
  );

endmodule
