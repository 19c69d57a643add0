// ============================================================================
// jv_tile.sv : Tile power domain with core, NI and TCM
// ============================================================================

module jv_tile #(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4,
    parameter int unsigned NODE      = 0
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,

    jv_link_if.tx                 req_out,
    jv_link_if.rx                 rsp_in,
    jv_tile_ctrl_if.tile          ctrl,

    input  logic                  irq_ext_i
);

  import jv_pkg::*;

  // ==========================================================================
  // Internal boundaries
  // ==========================================================================
  jv_mem_if #(.DATA_W(64))  icache_mem ();
  jv_mem_if #(.DATA_W(64))  lsu_mem ();
  jv_mem_if #(.DATA_W(512)) vlsu_mem ();
  jv_tcm_if #(.DATA_W(64))  core_tcm ();
  jv_tcm_if #(.DATA_W(256)) vlsu_tcm ();
  jv_tcfg_if                tcfg ();
  jv_vdisp_if               vdisp ();

  // ==========================================================================
  // Scalar core
  // ==========================================================================
  jv_core u_core (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .hart_id_i(XLEN'(NODE)),
      .imem     (icache_mem.requester),
      .dmem     (lsu_mem.requester),
      .tcm      (core_tcm.requester),
      .tcfg     (tcfg.core),
      .vdisp    (vdisp.core),
      .irq_ext_i(irq_ext_i)
  );

  // ==========================================================================
  // Network interface
  // ==========================================================================
  jv_ni #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS),
      .NODE     (NODE)
  ) u_ni (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .icache    (icache_mem.ni),
      .lsu       (lsu_mem.ni),
      .vlsu      (vlsu_mem.ni),
      .req_out   (req_out),
      .rsp_in    (rsp_in),
      .ctrl      (ctrl),
      .tcfg      (tcfg.ni),
      .vec_idle_i(vdisp.idle)
  );

  // ==========================================================================
  // Tightly coupled memory
  // ==========================================================================
  jv_tcm u_tcm (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .scalar(core_tcm.tcm),
      .vector(vlsu_tcm.tcm)
  );

  // ==========================================================================
  // Vector unit ports, idle until the vector unit is placed here
  // ==========================================================================
  assign vlsu_mem.req_valid = 1'b0;
  assign vlsu_mem.req_op    = OP_READ;
  assign vlsu_mem.req_size  = SZ_64;
  assign vlsu_mem.req_addr  = '0;
  assign vlsu_mem.req_wdata = '0;
  assign vlsu_mem.req_wmask = '0;
  assign vlsu_mem.rsp_ready = 1'b1;

  assign vlsu_tcm.req_valid = 1'b0;
  assign vlsu_tcm.req_op    = TOP_READ;
  assign vlsu_tcm.req_size  = SZ_32;
  assign vlsu_tcm.req_addr  = '0;
  assign vlsu_tcm.req_wdata = '0;
  assign vlsu_tcm.req_wmask = '0;

  assign vdisp.ready              = 1'b0;
  assign vdisp.mem_done           = 1'b0;
  assign vdisp.mem_fault          = 1'b0;
  assign vdisp.mem_fault_vstart   = '0;
  assign vdisp.mem_fault_addr     = '0;
  assign vdisp.mem_fault_cause    = '0;
  assign vdisp.mem_trim           = 1'b0;
  assign vdisp.mem_new_vl         = '0;
  assign vdisp.xres_valid         = 1'b0;
  assign vdisp.xres               = '0;
  assign vdisp.vxsat_set          = 1'b0;
  assign vdisp.idle               = 1'b1;
  assign vdisp.vload_unsent       = 1'b0;
  assign vdisp.vstore_unsent      = 1'b0;
  assign vdisp.remote_below_limit = 1'b1;
  assign vdisp.bus_err            = 1'b0;
  assign vdisp.bus_err_addr       = '0;

endmodule
