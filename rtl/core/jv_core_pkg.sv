// ============================================================================
// jv_core_pkg.sv : Scalar core decode and pipeline types
// ============================================================================

package jv_core_pkg;

  // ==========================================================================
  // Execution controls
  // ==========================================================================
  typedef enum logic [3:0] {
    ALU_ADD  = 4'd0,
    ALU_SUB  = 4'd1,
    ALU_SLL  = 4'd2,
    ALU_SLT  = 4'd3,
    ALU_SLTU = 4'd4,
    ALU_XOR  = 4'd5,
    ALU_SRL  = 4'd6,
    ALU_SRA  = 4'd7,
    ALU_OR   = 4'd8,
    ALU_AND  = 4'd9,
    ALU_PASS = 4'd10
  } alu_op_e;

  typedef enum logic [1:0] {
    OPA_RS1  = 2'd0,
    OPA_PC   = 2'd1,
    OPA_ZERO = 2'd2
  } opa_sel_e;

  typedef enum logic [1:0] {
    MUL_LO    = 2'd0,
    MUL_HSS   = 2'd1,
    MUL_HSU   = 2'd2,
    MUL_HUU   = 2'd3
  } mul_op_e;

  typedef enum logic [1:0] {
    DIV_DIV  = 2'd0,
    DIV_DIVU = 2'd1,
    DIV_REM  = 2'd2,
    DIV_REMU = 2'd3
  } div_op_e;

  // Memory access class
  typedef enum logic [2:0] {
    MEM_NONE  = 3'd0,
    MEM_LOAD  = 3'd1,
    MEM_STORE = 3'd2,
    MEM_AMO   = 3'd3,
    MEM_LR    = 3'd4,
    MEM_SC    = 3'd5
  } mem_kind_e;

  // Address regions seen by the core
  typedef enum logic [2:0] {
    RGN_NONE   = 3'd0,
    RGN_TCM    = 3'd1,
    RGN_TREG   = 3'd2,
    RGN_SYNC   = 3'd3,
    RGN_SHARED = 3'd4,
    RGN_DRAM   = 3'd5
  } region_e;

  // Trap causes
  localparam logic [5:0] EXC_IADDR_MISALIGN = 6'd0;
  localparam logic [5:0] EXC_IACCESS        = 6'd1;
  localparam logic [5:0] EXC_ILLEGAL        = 6'd2;
  localparam logic [5:0] EXC_BREAKPOINT     = 6'd3;
  localparam logic [5:0] EXC_LADDR_MISALIGN = 6'd4;
  localparam logic [5:0] EXC_LACCESS        = 6'd5;
  localparam logic [5:0] EXC_SADDR_MISALIGN = 6'd6;
  localparam logic [5:0] EXC_SACCESS        = 6'd7;
  localparam logic [5:0] EXC_ECALL_U        = 6'd8;
  localparam logic [5:0] EXC_ECALL_M        = 6'd11;

  localparam logic [5:0] IRQ_MSI    = 6'd3;
  localparam logic [5:0] IRQ_MTI    = 6'd7;
  localparam logic [5:0] IRQ_MEI    = 6'd11;
  localparam logic [5:0] IRQ_BUSERR = 6'd16;

  // Bus-error kinds in mbuserrcause
  localparam logic [1:0] BUSERR_SCALAR_STORE = 2'd1;
  localparam logic [1:0] BUSERR_VECTOR_LOAD  = 2'd2;
  localparam logic [1:0] BUSERR_VECTOR_STORE = 2'd3;

  // Privilege levels
  localparam logic [1:0] PRIV_U = 2'b00;
  localparam logic [1:0] PRIV_M = 2'b11;

  // ==========================================================================
  // Decoded instruction
  // ==========================================================================
  typedef struct packed {
    logic       illegal;
    logic       rd_we;
    logic [4:0] rd;
    logic       rs1_used;
    logic       rs2_used;
    logic [4:0] rs1;
    logic [4:0] rs2;
    alu_op_e    alu_op;
    opa_sel_e   opa_sel;
    logic       opb_imm;
    logic       word;
    logic       branch;
    logic       jal;
    logic       jalr;
    mem_kind_e  mem;
    logic [1:0] mem_size;
    logic       mem_unsigned;
    jv_pkg::op_e amo_op;
    logic       mul;
    mul_op_e    mul_op;
    logic       div;
    div_op_e    div_op;
    logic       csr;
    logic       ecall;
    logic       ebreak;
    logic       mret;
    logic       wfi;
    logic       fence;
    logic       fence_i;
    logic       vec;
    logic       vset;
    logic       vmem;
    logic       vstore;
    logic       vxres;
    logic       vrange;
    logic [1:0] veew;
  } ctrl_t;

  // Exception carried down the pipeline
  typedef struct packed {
    logic        valid;
    logic [5:0]  cause;
    logic [63:0] tval;
  } exc_t;

endpackage
