// ============================================================================
// jv_tile.sv : Tile power domain with core, NI and TCM
// ============================================================================

module jv_tile #(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [jv_pkg::NODE_W-1:0] node_i,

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
      .hart_id_i(XLEN'(node_i)),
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
      .MESH_ROWS(MESH_ROWS)
  ) u_ni (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .node_i    (node_i),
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
  // Vector unit
  // ==========================================================================
  jv_vec u_vec (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .disp  (vdisp.vec),
      .mem   (vlsu_mem.requester),
      .tcm   (vlsu_tcm.requester),
      .cfg_i (tcfg.cfg)
  );

endmodule
