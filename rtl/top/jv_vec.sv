// ============================================================================
// jv_vec.sv : Vector unit with sequencer, lanes, cross-lane unit, VLSU
// ============================================================================

module jv_vec
  import jv_vec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    jv_vdisp_if.vec     disp,
    jv_mem_if.requester mem,
    jv_tcm_if.requester tcm,

    input jv_pkg::part_cfg_t cfg_i
);

  // ==========================================================================
  // Unit boundaries
  // ==========================================================================
  // User sides of the VRF ports are 256 bits in lane order; every lane has
  // its own 64-bit instance of each port.
  jv_varith_if arith ();
  jv_vmem_if vmem ();
  jv_vxl_if vxlc ();
  jv_vrf_if vlsu_ld ();
  jv_vrf_if vlsu_st ();
  jv_vrf_if vlsu_ix ();
  jv_vrf_if vxl ();
  jv_vsave_if vsave ();

  jv_varith_if lane_arith[N_LANES] ();
  jv_vrf_if #(.DATA_W(LANE_W)) lane_ld[N_LANES] ();
  jv_vrf_if #(.DATA_W(LANE_W)) lane_st[N_LANES] ();
  jv_vrf_if #(.DATA_W(LANE_W)) lane_ix[N_LANES] ();
  jv_vrf_if #(.DATA_W(LANE_W)) lane_xl[N_LANES] ();
  jv_vsave_if #(.DATA_W(LANE_W)) lane_save[N_LANES] ();

  logic [N_LANES-1:0][LANE_W-1:0] v0_word;
  logic [   VLEN-1:0]             v0;
  logic [N_LANES-1:0]             lane_ready;
  logic [N_LANES-1:0]             lane_vxsat;

  assign v0 = v0_word;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  jv_vseq u_vseq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .disp  (disp),
      .arith (arith.seq),
      .vmem  (vmem.seq),
      .vxl   (vxlc.seq)
  );

  // ==========================================================================
  // Lanes
  // ==========================================================================
  for (genvar l = 0; l < N_LANES; l++) begin : g_lane
    // Issue fans out to every lane
    assign lane_arith[l].valid               = arith.valid;
    assign lane_arith[l].uop                 = arith.uop;
    assign lane_ready[l]                     = lane_arith[l].ready;
    assign lane_vxsat[l]                     = lane_arith[l].vxsat;

    // VRF ports, lane l holds bits 64 l + 63 to 64 l
    assign lane_ld[l].rd_en                  = vlsu_ld.rd_en;
    assign lane_ld[l].rd_reg                 = vlsu_ld.rd_reg;
    assign lane_ld[l].wr_en                  = vlsu_ld.wr_en;
    assign lane_ld[l].wr_reg                 = vlsu_ld.wr_reg;
    assign lane_ld[l].wr_data                = vlsu_ld.wr_data[LANE_W*l+:LANE_W];
    assign lane_ld[l].wr_be                  = vlsu_ld.wr_be[LANE_B*l+:LANE_B];
    assign vlsu_ld.rd_data[LANE_W*l+:LANE_W] = lane_ld[l].rd_data;

    assign lane_st[l].rd_en                  = vlsu_st.rd_en;
    assign lane_st[l].rd_reg                 = vlsu_st.rd_reg;
    assign lane_st[l].wr_en                  = vlsu_st.wr_en;
    assign lane_st[l].wr_reg                 = vlsu_st.wr_reg;
    assign lane_st[l].wr_data                = vlsu_st.wr_data[LANE_W*l+:LANE_W];
    assign lane_st[l].wr_be                  = vlsu_st.wr_be[LANE_B*l+:LANE_B];
    assign vlsu_st.rd_data[LANE_W*l+:LANE_W] = lane_st[l].rd_data;

    assign lane_ix[l].rd_en                  = vlsu_ix.rd_en;
    assign lane_ix[l].rd_reg                 = vlsu_ix.rd_reg;
    assign lane_ix[l].wr_en                  = vlsu_ix.wr_en;
    assign lane_ix[l].wr_reg                 = vlsu_ix.wr_reg;
    assign lane_ix[l].wr_data                = vlsu_ix.wr_data[LANE_W*l+:LANE_W];
    assign lane_ix[l].wr_be                  = vlsu_ix.wr_be[LANE_B*l+:LANE_B];
    assign vlsu_ix.rd_data[LANE_W*l+:LANE_W] = lane_ix[l].rd_data;

    assign lane_xl[l].rd_en                  = vxl.rd_en;
    assign lane_xl[l].rd_reg                 = vxl.rd_reg;
    assign lane_xl[l].wr_en                  = vxl.wr_en;
    assign lane_xl[l].wr_reg                 = vxl.wr_reg;
    assign lane_xl[l].wr_data                = vxl.wr_data[LANE_W*l+:LANE_W];
    assign lane_xl[l].wr_be                  = vxl.wr_be[LANE_B*l+:LANE_B];
    assign vxl.rd_data[LANE_W*l+:LANE_W]     = lane_xl[l].rd_data;

    assign lane_save[l].wr_en                = vsave.wr_en;
    assign lane_save[l].wr_slot              = vsave.wr_slot;
    assign lane_save[l].wr_data              = vsave.wr_data[LANE_W*l+:LANE_W];

    jv_vlane u_lane (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .lane_i (2'(l)),
        .arith  (lane_arith[l].lane),
        .vlsu_ld(lane_ld[l].vrf),
        .vlsu_st(lane_st[l].vrf),
        .vlsu_ix(lane_ix[l].vrf),
        .vxl    (lane_xl[l].vrf),
        .save   (lane_save[l].lane),
        .v0_o   (v0_word[l])
    );
  end

  // Every lane behaves alike, so lane 0 stands for all of them on write-back
  assign arith.ready    = &lane_ready;
  assign arith.wb_valid = lane_arith[0].wb_valid;
  assign arith.wb_id    = lane_arith[0].wb_id;
  assign arith.wb_last  = lane_arith[0].wb_last;
  assign arith.vxsat    = |lane_vxsat;

  // ==========================================================================
  // Cross-lane unit
  // ==========================================================================
  jv_vxlane u_vxlane (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ctrl  (vxlc.xl),
      .vrf   (vxl.user),
      .save  (vsave.xl),
      .v0_i  (v0)
  );

  // ==========================================================================
  // Load-store unit
  // ==========================================================================
  jv_vlsu u_vlsu (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .vmem      (vmem.lsu),
      .vrf_ld    (vlsu_ld.user),
      .vrf_st    (vlsu_st.user),
      .vrf_ix    (vlsu_ix.user),
      .v0_i      (v0),
      .mem       (mem),
      .tcm       (tcm),
      .pmp_cfg_i (disp.pmp_cfg),
      .pmp_addr_i(disp.pmp_addr),
      .priv_m_i  (disp.priv_m),
      .cfg_i     (cfg_i)
  );

endmodule
