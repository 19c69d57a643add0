// ============================================================================
// jv_core_decode.sv : RV64IMA Zicsr Zve64x instruction decoder
// ============================================================================

module jv_core_decode
  import jv_core_pkg::*;
(
    input  logic [31:0] instr_i,
    input  logic [1:0]  priv_i,
    input  logic        tw_i,
    input  logic [63:0] vtype_i,
    input  logic [8:0]  vl_i,
    input  logic        vstart_zero_i,
    input  logic        vs_off_i,
    output ctrl_t       ctrl_o,
    output logic [63:0] imm_o
);

  // ==========================================================================
  // Opcodes
  // ==========================================================================
  localparam logic [6:0] OPC_LOAD     = 7'b0000011;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM   = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC    = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE    = 7'b0100011;
  localparam logic [6:0] OPC_AMO      = 7'b0101111;
  localparam logic [6:0] OPC_OP       = 7'b0110011;
  localparam logic [6:0] OPC_LUI      = 7'b0110111;
  localparam logic [6:0] OPC_OP32     = 7'b0111011;
  localparam logic [6:0] OPC_BRANCH   = 7'b1100011;
  localparam logic [6:0] OPC_JALR     = 7'b1100111;
  localparam logic [6:0] OPC_JAL      = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM   = 7'b1110011;

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [4:0] rd;
  logic [4:0] rs1;
  logic [4:0] rs2;

  assign opcode = instr_i[6:0];
  assign funct3 = instr_i[14:12];
  assign funct7 = instr_i[31:25];
  assign funct5 = instr_i[31:27];
  assign rd     = instr_i[11:7];
  assign rs1    = instr_i[19:15];
  assign rs2    = instr_i[24:20];

  // ==========================================================================
  // Immediates
  // ==========================================================================
  logic [63:0] imm_i;
  logic [63:0] imm_s;
  logic [63:0] imm_b;
  logic [63:0] imm_u;
  logic [63:0] imm_j;

  assign imm_i = {{52{instr_i[31]}}, instr_i[31:20]};
  assign imm_s = {{52{instr_i[31]}}, instr_i[31:25], instr_i[11:7]};
  assign imm_b = {{51{instr_i[31]}}, instr_i[31], instr_i[7], instr_i[30:25], instr_i[11:8], 1'b0};
  assign imm_u = {{32{instr_i[31]}}, instr_i[31:12], 12'd0};
  assign imm_j = {{43{instr_i[31]}}, instr_i[31], instr_i[19:12], instr_i[20], instr_i[30:21], 1'b0};

  // ==========================================================================
  // Vector instructions
  // ==========================================================================
  logic        v_vector;
  logic        v_illegal;
  logic        v_vec;
  logic        v_vset;
  logic        v_vmem;
  logic        v_vstore;
  logic        v_vxres;
  logic        v_vrange;
  logic [1:0]  v_veew;
  logic        v_rd_we;
  logic        v_rs1_used;
  logic        v_rs2_used;
  logic [63:0] v_imm;

  jv_core_vdecode u_vdecode (
      .instr_i      (instr_i),
      .vtype_i      (vtype_i),
      .vl_i         (vl_i),
      .vstart_zero_i(vstart_zero_i),
      .vs_off_i     (vs_off_i),
      .vector_o     (v_vector),
      .illegal_o    (v_illegal),
      .vec_o        (v_vec),
      .vset_o       (v_vset),
      .vmem_o       (v_vmem),
      .vstore_o     (v_vstore),
      .vxres_o      (v_vxres),
      .vrange_o     (v_vrange),
      .veew_o       (v_veew),
      .rd_we_o      (v_rd_we),
      .rs1_used_o   (v_rs1_used),
      .rs2_used_o   (v_rs2_used),
      .imm_o        (v_imm)
  );

  // ==========================================================================
  // Decode
  // ==========================================================================
  always_comb begin
    ctrl_o              = '0;
    ctrl_o.rd           = rd;
    ctrl_o.rs1          = rs1;
    ctrl_o.rs2          = rs2;
    ctrl_o.alu_op       = ALU_ADD;
    ctrl_o.opa_sel      = OPA_RS1;
    ctrl_o.mem          = MEM_NONE;
    ctrl_o.amo_op       = jv_pkg::OP_AMOSWAP;
    ctrl_o.mul_op       = MUL_LO;
    ctrl_o.div_op       = DIV_DIV;
    imm_o               = imm_i;

    unique case (opcode)
      OPC_LUI: begin
        ctrl_o.rd_we   = 1'b1;
        ctrl_o.opa_sel = OPA_ZERO;
        ctrl_o.opb_imm = 1'b1;
        imm_o          = imm_u;
      end

      OPC_AUIPC: begin
        ctrl_o.rd_we   = 1'b1;
        ctrl_o.opa_sel = OPA_PC;
        ctrl_o.opb_imm = 1'b1;
        imm_o          = imm_u;
      end

      OPC_JAL: begin
        ctrl_o.rd_we   = 1'b1;
        ctrl_o.jal     = 1'b1;
        ctrl_o.opa_sel = OPA_PC;
        imm_o          = imm_j;
      end

      OPC_JALR: begin
        ctrl_o.rd_we    = 1'b1;
        ctrl_o.jalr     = 1'b1;
        ctrl_o.rs1_used = 1'b1;
        ctrl_o.opa_sel  = OPA_PC;
        ctrl_o.illegal  = (funct3 != 3'b000);
      end

      OPC_BRANCH: begin
        ctrl_o.branch   = 1'b1;
        ctrl_o.rs1_used = 1'b1;
        ctrl_o.rs2_used = 1'b1;
        ctrl_o.illegal  = (funct3 == 3'b010) || (funct3 == 3'b011);
        imm_o           = imm_b;
      end

      OPC_LOAD: begin
        ctrl_o.rd_we        = 1'b1;
        ctrl_o.rs1_used     = 1'b1;
        ctrl_o.mem          = MEM_LOAD;
        ctrl_o.mem_size     = funct3[1:0];
        ctrl_o.mem_unsigned = funct3[2];
        ctrl_o.illegal      = (funct3 == 3'b111);
      end

      OPC_STORE: begin
        ctrl_o.rs1_used = 1'b1;
        ctrl_o.rs2_used = 1'b1;
        ctrl_o.mem      = MEM_STORE;
        ctrl_o.mem_size = funct3[1:0];
        ctrl_o.illegal  = funct3[2];
        imm_o           = imm_s;
      end

      OPC_OP_IMM, OPC_OP_IMM32: begin
        ctrl_o.rd_we    = 1'b1;
        ctrl_o.rs1_used = 1'b1;
        ctrl_o.opb_imm  = 1'b1;
        ctrl_o.word     = (opcode == OPC_OP_IMM32);
        unique case (funct3)
          3'b000: ctrl_o.alu_op = ALU_ADD;
          3'b010: ctrl_o.alu_op = ALU_SLT;
          3'b011: ctrl_o.alu_op = ALU_SLTU;
          3'b100: ctrl_o.alu_op = ALU_XOR;
          3'b110: ctrl_o.alu_op = ALU_OR;
          3'b111: ctrl_o.alu_op = ALU_AND;
          3'b001: ctrl_o.alu_op = ALU_SLL;
          default: ctrl_o.alu_op = instr_i[30] ? ALU_SRA : ALU_SRL;
        endcase
        if (opcode == OPC_OP_IMM32) begin
          unique case (funct3)
            3'b000:  ctrl_o.illegal = 1'b0;
            3'b001:  ctrl_o.illegal = (funct7 != 7'b0000000);
            3'b101:  ctrl_o.illegal = (funct7 != 7'b0000000) && (funct7 != 7'b0100000);
            default: ctrl_o.illegal = 1'b1;
          endcase
        end else begin
          unique case (funct3)
            3'b001:  ctrl_o.illegal = (instr_i[31:26] != 6'b000000);
            3'b101:  ctrl_o.illegal = (instr_i[31:26] != 6'b000000) &&
                                      (instr_i[31:26] != 6'b010000);
            default: ctrl_o.illegal = 1'b0;
          endcase
        end
      end

      OPC_OP, OPC_OP32: begin
        ctrl_o.rd_we    = 1'b1;
        ctrl_o.rs1_used = 1'b1;
        ctrl_o.rs2_used = 1'b1;
        ctrl_o.word     = (opcode == OPC_OP32);
        if (funct7 == 7'b0000001) begin
          if (funct3[2]) begin
            ctrl_o.div    = 1'b1;
            ctrl_o.div_op = div_op_e'(funct3[1:0]);
          end else begin
            ctrl_o.mul    = 1'b1;
            ctrl_o.mul_op = mul_op_e'(funct3[1:0]);
          end
          ctrl_o.illegal = (opcode == OPC_OP32) && (funct3[2:0] inside {3'b001, 3'b010, 3'b011});
        end else begin
          unique case (funct3)
            3'b000: ctrl_o.alu_op = instr_i[30] ? ALU_SUB : ALU_ADD;
            3'b001: ctrl_o.alu_op = ALU_SLL;
            3'b010: ctrl_o.alu_op = ALU_SLT;
            3'b011: ctrl_o.alu_op = ALU_SLTU;
            3'b100: ctrl_o.alu_op = ALU_XOR;
            3'b101: ctrl_o.alu_op = instr_i[30] ? ALU_SRA : ALU_SRL;
            3'b110: ctrl_o.alu_op = ALU_OR;
            default: ctrl_o.alu_op = ALU_AND;
          endcase
          if (funct7 == 7'b0100000) begin
            ctrl_o.illegal = !((funct3 == 3'b000) || (funct3 == 3'b101));
          end else begin
            ctrl_o.illegal = (funct7 != 7'b0000000);
          end
          if (opcode == OPC_OP32 && !(funct3 inside {3'b000, 3'b001, 3'b101})) begin
            ctrl_o.illegal = 1'b1;
          end
        end
      end

      OPC_AMO: begin
        ctrl_o.rd_we    = 1'b1;
        ctrl_o.rs1_used = 1'b1;
        ctrl_o.rs2_used = 1'b1;
        ctrl_o.mem_size = funct3[1:0];
        ctrl_o.illegal  = !((funct3 == 3'b010) || (funct3 == 3'b011));
        imm_o           = '0;
        ctrl_o.mem      = MEM_AMO;
        unique case (funct5)
          5'b00010: begin
            ctrl_o.mem      = MEM_LR;
            ctrl_o.rs2_used = 1'b0;
            if (rs2 != 5'd0) ctrl_o.illegal = 1'b1;
          end
          5'b00011: ctrl_o.mem    = MEM_SC;
          5'b00001: ctrl_o.amo_op = jv_pkg::OP_AMOSWAP;
          5'b00000: ctrl_o.amo_op = jv_pkg::OP_AMOADD;
          5'b00100: ctrl_o.amo_op = jv_pkg::OP_AMOXOR;
          5'b01100: ctrl_o.amo_op = jv_pkg::OP_AMOAND;
          5'b01000: ctrl_o.amo_op = jv_pkg::OP_AMOOR;
          5'b10000: ctrl_o.amo_op = jv_pkg::OP_AMOMIN;
          5'b10100: ctrl_o.amo_op = jv_pkg::OP_AMOMAX;
          5'b11000: ctrl_o.amo_op = jv_pkg::OP_AMOMINU;
          5'b11100: ctrl_o.amo_op = jv_pkg::OP_AMOMAXU;
          default:  ctrl_o.illegal = 1'b1;
        endcase
      end

      OPC_MISC_MEM: begin
        unique case (funct3)
          3'b000:  ctrl_o.fence   = 1'b1;
          3'b001:  ctrl_o.fence_i = 1'b1;
          default: ctrl_o.illegal = 1'b1;
        endcase
      end

      OPC_SYSTEM: begin
        if (funct3 == 3'b000) begin
          unique case (instr_i[31:7])
            25'h0000000: ctrl_o.ecall  = 1'b1;
            25'h0002000: ctrl_o.ebreak = 1'b1;
            25'h0604000: begin
              ctrl_o.mret    = 1'b1;
              ctrl_o.illegal = (priv_i != PRIV_M);
            end
            25'h020A000: begin
              ctrl_o.wfi     = 1'b1;
              ctrl_o.illegal = (priv_i != PRIV_M) && tw_i;
            end
            default: ctrl_o.illegal = 1'b1;
          endcase
        end else if (funct3 == 3'b100) begin
          ctrl_o.illegal = 1'b1;
        end else begin
          ctrl_o.csr      = 1'b1;
          ctrl_o.rd_we    = 1'b1;
          ctrl_o.rs1_used = !funct3[2];
          imm_o           = {59'd0, rs1};
        end
      end

      default: begin
        ctrl_o.illegal  = !v_vector || v_illegal;
        ctrl_o.vec      = v_vec;
        ctrl_o.vset     = v_vset;
        ctrl_o.vmem     = v_vmem;
        ctrl_o.vstore   = v_vstore;
        ctrl_o.vxres    = v_vxres;
        ctrl_o.vrange   = v_vrange;
        ctrl_o.veew     = v_veew;
        ctrl_o.rd_we    = v_rd_we;
        ctrl_o.rs1_used = v_rs1_used;
        ctrl_o.rs2_used = v_rs2_used;
        imm_o           = v_imm;
      end
    endcase

    if (ctrl_o.rd == 5'd0) begin
      ctrl_o.rd_we = 1'b0;
    end
    if (!ctrl_o.rs1_used) begin
      ctrl_o.rs1 = 5'd0;
    end
    if (!ctrl_o.rs2_used) begin
      ctrl_o.rs2 = 5'd0;
    end
  end

endmodule
