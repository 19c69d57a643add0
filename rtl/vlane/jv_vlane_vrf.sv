// ============================================================================
// jv_vlane_vrf.sv : Lane slice of the vector register file
// ============================================================================

module jv_vlane_vrf
  import jv_vec_pkg::*;
(
    input logic clk_i,

    // Arithmetic reads, issue cycle
    input  logic [VREG_W-1:0] a_reg_i,
    input  logic [VREG_W-1:0] b_reg_i,
    input  logic [VREG_W-1:0] c_reg_i,
    output logic [LANE_W-1:0] a_data_o,
    output logic [LANE_W-1:0] b_data_o,
    output logic [LANE_W-1:0] c_data_o,

    // Arithmetic write, bit enables
    input logic              wr_en_i,
    input logic [VREG_W-1:0] wr_reg_i,
    input logic [LANE_W-1:0] wr_data_i,
    input logic [LANE_W-1:0] wr_bits_i,

    // External ports
    jv_vrf_if.vrf vlsu_ld,
    jv_vrf_if.vrf vlsu_st,
    jv_vrf_if.vrf vlsu_ix,
    jv_vrf_if.vrf vxl,

    output logic [LANE_W-1:0] v0_o
);

  logic [LANE_W-1:0] regs_q[N_VREGS];

  // ==========================================================================
  // Reads
  // ==========================================================================
  assign a_data_o        = regs_q[a_reg_i];
  assign b_data_o        = regs_q[b_reg_i];
  assign c_data_o        = regs_q[c_reg_i];
  assign vlsu_ld.rd_data = '0;
  assign v0_o            = regs_q[0];

  // Reads of the load-store unit and the cross-lane unit are registered
  // here, so that no path crosses the lane boundary twice. Their data
  // follows rd_en and rd_reg by one cycle.
  logic [LANE_W-1:0] st_data_q;
  logic [LANE_W-1:0] ix_data_q;
  logic [LANE_W-1:0] vxl_rd_q;

  always_ff @(posedge clk_i) begin
    if (vlsu_st.rd_en) st_data_q <= regs_q[vlsu_st.rd_reg];
    if (vlsu_ix.rd_en) ix_data_q <= regs_q[vlsu_ix.rd_reg];
    if (vxl.rd_en) vxl_rd_q <= regs_q[vxl.rd_reg];
  end

  assign vlsu_st.rd_data = st_data_q;
  assign vlsu_ix.rd_data = ix_data_q;
  assign vxl.rd_data     = vxl_rd_q;

  // ==========================================================================
  // Writes
  // ==========================================================================
  // The ports never write one register in the same cycle. Should they, the
  // load port wins over the arithmetic port and the cross-lane port over both.
  // Choosing between the byte-wide ports before the bit-wide arithmetic write
  // maps to fewer cells than a priority chain per bit.
  logic [N_VREGS-1:0] arith_hit;

  always_comb begin
    for (int r = 0; r < N_VREGS; r++) begin
      arith_hit[r] = wr_en_i && wr_reg_i == VREG_W'(r);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < N_VREGS; r++) begin
      for (int i = 0; i < LANE_B; i++) begin
        logic       ld_hit;
        logic       xl_hit;
        logic [7:0] arith_bits;
        logic [7:0] old_byte;
        old_byte   = regs_q[r][8*i+:8];
        ld_hit     = vlsu_ld.wr_en && vlsu_ld.wr_reg == VREG_W'(r) && vlsu_ld.wr_be[i];
        xl_hit     = vxl.wr_en && vxl.wr_reg == VREG_W'(r) && vxl.wr_be[i];
        arith_bits = arith_hit[r] ? wr_bits_i[8*i+:8] : 8'h00;
        if (ld_hit || xl_hit) begin
          regs_q[r][8*i+:8] <= xl_hit ? vxl.wr_data[8*i+:8] : vlsu_ld.wr_data[8*i+:8];
        end else begin
          regs_q[r][8*i+:8] <= (wr_data_i[8*i+:8] & arith_bits) | (old_byte & ~arith_bits);
        end
      end
    end
  end

endmodule
