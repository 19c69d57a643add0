// ============================================================================
// jv_core_regfile.sv : Integer register file, two reads and one write
// ============================================================================

module jv_core_regfile (
    input  logic        clk_i,
    input  logic [4:0]  rs1_addr_i,
    input  logic [4:0]  rs2_addr_i,
    output logic [63:0] rs1_data_o,
    output logic [63:0] rs2_data_o,
    input  logic        we_i,
    input  logic [4:0]  rd_addr_i,
    input  logic [63:0] rd_data_i
);

  // Architectural state in flip-flops; x0 is not stored. The registers are
  // data, not control, so they come out of reset with undefined contents.
  logic [63:0] regs_q [1:31];

  always_ff @(posedge clk_i) begin
    if (we_i && rd_addr_i != 5'd0) begin
      regs_q[rd_addr_i] <= rd_data_i;
    end
  end

  // Reads see the write of the same cycle
  always_comb begin
    if (rs1_addr_i == 5'd0) begin
      rs1_data_o = '0;
    end else if (we_i && rd_addr_i == rs1_addr_i) begin
      rs1_data_o = rd_data_i;
    end else begin
      rs1_data_o = regs_q[rs1_addr_i];
    end
    if (rs2_addr_i == 5'd0) begin
      rs2_data_o = '0;
    end else if (we_i && rd_addr_i == rs2_addr_i) begin
      rs2_data_o = rd_data_i;
    end else begin
      rs2_data_o = regs_q[rs2_addr_i];
    end
  end

endmodule
