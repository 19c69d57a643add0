// ============================================================================
// jv_vec_pkg.sv : Vector unit parameters, micro-ops and commands
// ============================================================================

package jv_vec_pkg;

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam int unsigned VLEN       = 256;
  localparam int unsigned VLENB      = VLEN / 8;
  localparam int unsigned N_LANES    = 4;
  localparam int unsigned LANE_W     = 64;
  localparam int unsigned LANE_B     = LANE_W / 8;
  localparam int unsigned N_VREGS    = 32;
  localparam int unsigned VREG_W     = $clog2(N_VREGS);
  localparam int unsigned VL_W       = 9;

  // Instruction ids between dispatch and completion
  localparam int unsigned SB_DEPTH   = 32;
  localparam int unsigned VID_W      = $clog2(SB_DEPTH);

  // Load and store groups
  localparam int unsigned MEM_INFLIGHT   = 16;
  localparam int unsigned REMOTE_OUTST   = 16;
  localparam int unsigned REMOTE_UNSENT  = 64;

  // ==========================================================================
  // Element width and register layout
  // ==========================================================================
  // Element i of a register sits in lane i mod 4, slot i / 4. The byte
  // placement therefore depends on the width, and every register carries the
  // width it was last written at. EW_1 is the mask layout: bit i sits in lane
  // i mod 4 at bit i / 4 of the lane word, so the mask of element i is always
  // in the lane that holds element i.
  typedef enum logic [2:0] {
    EW_8  = 3'd0,
    EW_16 = 3'd1,
    EW_32 = 3'd2,
    EW_64 = 3'd3,
    EW_1  = 3'd4
  } ew_e;

  // ==========================================================================
  // Lane micro-op
  // ==========================================================================
  typedef enum logic [6:0] {
    // Integer ALU
    LOP_ADD     = 7'd0,
    LOP_SUB     = 7'd1,
    LOP_RSUB    = 7'd2,
    LOP_MINU    = 7'd3,
    LOP_MIN     = 7'd4,
    LOP_MAXU    = 7'd5,
    LOP_MAX     = 7'd6,
    LOP_AND     = 7'd7,
    LOP_OR      = 7'd8,
    LOP_XOR     = 7'd9,
    LOP_SLL     = 7'd10,
    LOP_SRL     = 7'd11,
    LOP_SRA     = 7'd12,
    LOP_MERGE   = 7'd13,
    LOP_MVB     = 7'd14,
    LOP_ADC     = 7'd15,
    LOP_SBC     = 7'd16,
    LOP_ZEXT    = 7'd17,
    LOP_SEXT    = 7'd18,
    LOP_VID     = 7'd19,
    LOP_NSRL    = 7'd20,
    LOP_NSRA    = 7'd21,
    LOP_WADDU   = 7'd22,
    LOP_WSUBU   = 7'd23,
    // Results written as mask bits
    LOP_MADC    = 7'd24,
    LOP_MSBC    = 7'd25,
    LOP_MSEQ    = 7'd26,
    LOP_MSNE    = 7'd27,
    LOP_MSLTU   = 7'd28,
    LOP_MSLT    = 7'd29,
    LOP_MSLEU   = 7'd30,
    LOP_MSLE    = 7'd31,
    LOP_MSGTU   = 7'd32,
    LOP_MSGT    = 7'd33,
    // Mask logic, operands and result in the mask layout
    LOP_MAND    = 7'd36,
    LOP_MNAND   = 7'd37,
    LOP_MANDN   = 7'd38,
    LOP_MXOR    = 7'd39,
    LOP_MOR     = 7'd40,
    LOP_MNOR    = 7'd41,
    LOP_MORN    = 7'd42,
    LOP_MXNOR   = 7'd43,
    // Multiply and multiply-add
    LOP_MUL     = 7'd48,
    LOP_MULH    = 7'd49,
    LOP_MULHU   = 7'd50,
    LOP_MULHSU  = 7'd51,
    LOP_MACC    = 7'd52,
    LOP_NMSAC   = 7'd53,
    LOP_MADD    = 7'd54,
    LOP_NMSUB   = 7'd55,
    LOP_WMACCSU = 7'd56,
    LOP_WMACCUS = 7'd57,
    LOP_WMACCU  = 7'd58,
    // Divide
    LOP_DIVU    = 7'd60,
    LOP_DIV     = 7'd61,
    LOP_REMU    = 7'd62,
    LOP_REM     = 7'd63,
    // Fixed point
    LOP_SADDU   = 7'd64,
    LOP_SADD    = 7'd65,
    LOP_SSUBU   = 7'd66,
    LOP_SSUB    = 7'd67,
    LOP_AADDU   = 7'd68,
    LOP_AADD    = 7'd69,
    LOP_ASUBU   = 7'd70,
    LOP_ASUB    = 7'd71,
    LOP_SMUL    = 7'd72,
    LOP_SSRL    = 7'd73,
    LOP_SSRA    = 7'd74,
    LOP_NCLIPU  = 7'd75,
    LOP_NCLIP   = 7'd76
  } lop_e;

  // vwadd, vwsub and vwmacc are LOP_ADD, LOP_SUB and LOP_MACC with a wide
  // destination; their unsigned forms have codes of their own.

  // Width of an operand or of the result relative to SEW
  typedef enum logic [2:0] {
    OW_SEW   = 3'd0,
    OW_WIDE  = 3'd1,
    OW_MASK  = 3'd2,
    OW_EXT2  = 3'd3,
    OW_EXT4  = 3'd4,
    OW_EXT8  = 3'd5
  } ow_e;

  // One element group of one instruction, broadcast to the four lanes. The
  // lanes read a_reg, b_reg and c_reg in the issue cycle and write d_reg at a
  // fixed latency with the byte enables of the active elements.
  //
  // Operand roles: a is vs2, b is vs1 or the scalar, c is the old
  // destination (accumulator, mask read-modify-write). Widening: the narrow
  // operands come from half a_part[0] of their lane word. Narrowing: one
  // micro-op per wide source register, writing half d_half of the destination
  // word. Extension by 4 or 8: a_part selects the quarter or eighth.
  typedef struct packed {
    logic [VID_W-1:0]      id;
    logic                  last;
    lop_e                  op;
    ew_e                   sew;
    ow_e                   a_w;
    ow_e                   d_w;
    logic                  b_scalar;
    logic [VREG_W-1:0]     a_reg;
    logic [VREG_W-1:0]     b_reg;
    logic [VREG_W-1:0]     c_reg;
    logic [VREG_W-1:0]     d_reg;
    logic [2:0]            a_part;
    logic [2:0]            b_part;
    logic                  d_half;
    logic [63:0]           scalar;
    // Active elements: index of the element in lane 0, slot 0 of the word
    // processed, at the width act_w. Element e = elem0 + 4 k + lane.
    logic [VL_W-1:0]       elem0;
    ew_e                   act_w;
    logic [VL_W-1:0]       vl;
    logic [VL_W-1:0]       vstart;
    logic                  vm;
    logic                  mask_operand;
    logic [1:0]            vxrm;
    // d_reg also holds a source at another layout: the bits the micro-op
    // keeps come from the lane's save slot d_reg mod 4
    logic                  merge;
  } lane_uop_t;

  // ==========================================================================
  // Load-store unit command
  // ==========================================================================
  typedef enum logic [2:0] {
    VM_UNIT    = 3'd0,
    VM_STRIDED = 3'd1,
    VM_IDX_UNO = 3'd2,
    VM_IDX_ORD = 3'd3,
    VM_WHOLE   = 3'd4,
    VM_MASK    = 3'd5
  } vmode_e;

  typedef struct packed {
    logic [VID_W-1:0]      id;
    logic                  store;
    vmode_e                mode;
    logic                  ff;
    logic [2:0]            nf;
    ew_e                   eew;
    ew_e                   sew;
    logic [3:0]            data_regs;
    logic [3:0]            idx_regs;
    logic [VREG_W-1:0]     vd;
    logic [VREG_W-1:0]     vs2;
    logic                  vm;
    logic [VL_W-1:0]       vl;
    logic [VL_W-1:0]       vstart;
    logic [63:0]           base;
    logic [63:0]           stride;
    logic                  range_ok;
    logic [63:0]           pc;
  } vmem_cmd_t;

  // ==========================================================================
  // Cross-lane unit command
  // ==========================================================================
  typedef enum logic [4:0] {
    XOP_SLIDEUP    = 5'd0,
    XOP_SLIDEDOWN  = 5'd1,
    XOP_SLIDE1UP   = 5'd2,
    XOP_SLIDE1DOWN = 5'd3,
    XOP_RGATHER    = 5'd4,
    XOP_RGATHERX   = 5'd5,
    XOP_RGATHER16  = 5'd6,
    XOP_COMPRESS   = 5'd7,
    XOP_REDSUM     = 5'd8,
    XOP_REDAND     = 5'd9,
    XOP_REDOR      = 5'd10,
    XOP_REDXOR     = 5'd11,
    XOP_REDMINU    = 5'd12,
    XOP_REDMIN     = 5'd13,
    XOP_REDMAXU    = 5'd14,
    XOP_REDMAX     = 5'd15,
    XOP_WREDSUMU   = 5'd16,
    XOP_WREDSUM    = 5'd17,
    XOP_MV_XS      = 5'd18,
    XOP_MV_SX      = 5'd19,
    XOP_MVNR       = 5'd20,
    XOP_CPOP       = 5'd21,
    XOP_FIRST      = 5'd22,
    XOP_MSBF       = 5'd23,
    XOP_MSIF       = 5'd24,
    XOP_MSOF       = 5'd25,
    XOP_IOTA       = 5'd26,
    XOP_RELAYOUT   = 5'd27
  } xop_e;

  // Register groups are given as base and count. RELAYOUT rewrites vs2 in
  // place from layout from_w to layout sew, and with save set also writes its
  // value at layout save_w to the lanes' save slot vs2 mod 4. MVNR copies
  // using from_w. vlmax is
  // LMUL * VLEN / SEW of the instruction, which bounds slide and gather
  // sources when LMUL is fractional.
  typedef struct packed {
    logic [VID_W-1:0]      id;
    xop_e                  op;
    ew_e                   sew;
    ew_e                   from_w;
    logic [3:0]            regs;
    logic [VREG_W-1:0]     vd;
    logic [VREG_W-1:0]     vs1;
    logic [VREG_W-1:0]     vs2;
    logic                  vm;
    logic [VL_W-1:0]       vl;
    logic [VL_W-1:0]       vstart;
    logic [VL_W-1:0]       vlmax;
    logic [63:0]           scalar;
    logic                  save;
    ew_e                   save_w;
  } vxl_cmd_t;

  // Access fault causes reported by the load-store unit
  localparam logic [4:0] CAUSE_LOAD_MISALIGNED  = 5'd4;
  localparam logic [4:0] CAUSE_LOAD_FAULT       = 5'd5;
  localparam logic [4:0] CAUSE_STORE_MISALIGNED = 5'd6;
  localparam logic [4:0] CAUSE_STORE_FAULT      = 5'd7;

endpackage
