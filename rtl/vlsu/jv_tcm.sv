// ============================================================================
// jv_tcm.sv : Eight-bank tile TCM with scalar and vector ports
// ============================================================================

module jv_tcm (
    input logic         clk_i,
    input logic         rst_ni,
          jv_tcm_if.tcm scalar,
          jv_tcm_if.tcm vector
);

  import jv_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam int unsigned N_BANKS = 8;
  localparam int unsigned TCM_ROWS = 256;
  localparam int unsigned ROW_W = 256;
  localparam int unsigned ROW_BYTES = ROW_W / 8;
  localparam int unsigned BANK_SEL_W = $clog2(N_BANKS);
  localparam int unsigned ROW_SEL_W = $clog2(TCM_ROWS);
  localparam int unsigned DW_W = 64;
  localparam int unsigned DW_BYTES = DW_W / 8;
  localparam int unsigned DW_PER_ROW = ROW_W / DW_W;
  localparam int unsigned LANE_W = $clog2(DW_PER_ROW);
  localparam int unsigned BANK_LSB = $clog2(ROW_BYTES);
  localparam int unsigned ROW_LSB = BANK_LSB + BANK_SEL_W;

  typedef logic [BANK_SEL_W-1:0] bank_sel_t;
  typedef logic [ROW_SEL_W-1:0] row_sel_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ROW_BYTES-1:0] row_mask_t;

  // Scalar pipeline state
  typedef struct packed {
    logic                rmw;
    logic                amo;
    tcm_op_e             op;
    logic                word;
    logic                upper;
    bank_sel_t           bank;
    row_sel_t            row;
    logic [LANE_W-1:0]   lane;
    logic [DW_W-1:0]     wdata;
    logic [DW_BYTES-1:0] wmask;
  } scalar_stage_t;

  // Vector pipeline state
  typedef struct packed {
    logic      rmw;
    logic      full;
    bank_sel_t bank;
    row_sel_t  row;
    row_t      wdata;
    row_mask_t wmask;
  } vector_stage_t;

  // ==========================================================================
  // Request decode
  // ==========================================================================
  bank_sel_t     s_bank;
  bank_sel_t     v_bank;
  scalar_stage_t s_req;
  vector_stage_t v_req;

  assign s_bank = scalar.req_addr[ROW_LSB-1:BANK_LSB];
  assign v_bank = vector.req_addr[ROW_LSB-1:BANK_LSB];

  always_comb begin
    s_req       = '0;
    s_req.amo   = (scalar.req_op != TOP_READ) && (scalar.req_op != TOP_WRITE);
    s_req.rmw   = (scalar.req_op != TOP_READ);
    s_req.op    = scalar.req_op;
    s_req.word  = (scalar.req_size == SZ_4);
    s_req.upper = scalar.req_addr[2];
    s_req.bank  = s_bank;
    s_req.row   = scalar.req_addr[TCM_ADDR_W-1:ROW_LSB];
    s_req.lane  = scalar.req_addr[BANK_LSB-1:3];
    s_req.wdata = scalar.req_wdata;
    if (s_req.amo) begin
      s_req.wmask = (scalar.req_size == SZ_4) ? (scalar.req_addr[2] ? 8'hF0 : 8'h0F) : 8'hFF;
    end else begin
      s_req.wmask = scalar.req_wmask;
    end
  end

  // A vector write with every byte enabled goes straight to the macro
  always_comb begin
    v_req       = '0;
    v_req.full  = (vector.req_op == TOP_WRITE) && (&vector.req_wmask);
    v_req.rmw   = (vector.req_op == TOP_WRITE) && !(&vector.req_wmask);
    v_req.bank  = v_bank;
    v_req.row   = vector.req_addr[TCM_ADDR_W-1:ROW_LSB];
    v_req.wdata = vector.req_wdata;
    v_req.wmask = vector.req_wmask;
  end

  // ==========================================================================
  // Bank arbitration
  // ==========================================================================
  // A read-modify-write holds its bank for the two cycles after it reaches
  // the macro, while the row is read and written back. The scalar ready
  // comes from a flip-flop, so it cannot look at the bank of the request.
  // A scalar request that finds its bank held waits in the skid register,
  // which closes the scalar port and keeps the bank from the vector port
  // until the request goes in, so the banks see both ports in acceptance
  // order. A scalar request wins its bank over the vector port. The port
  // then stays closed while the vector request that lost waits.
  logic [N_BANKS-1:0] busy_read_q;
  logic [N_BANKS-1:0] busy_write_q;
  logic [N_BANKS-1:0] busy_read_d;
  logic [N_BANKS-1:0] bank_free;
  logic               s_ready_q;
  logic               yield_q;
  logic               yield_d;
  logic               skid_valid_q;
  scalar_stage_t      skid_q;
  logic               s_accept;
  logic               s_want;
  scalar_stage_t      s_head;
  bank_sel_t          s_head_bank;
  logic               s_grant;
  logic               v_grant;

  assign bank_free = ~(busy_read_q | busy_write_q);

  assign scalar.req_ready = rst_ni && s_ready_q;
  assign s_accept         = scalar.req_valid && scalar.req_ready;
  assign s_want           = skid_valid_q || s_accept;
  assign s_head           = skid_valid_q ? skid_q : s_req;
  assign s_head_bank      = s_head.bank;
  assign s_grant          = s_want && bank_free[s_head_bank];

  assign vector.req_ready = rst_ni && bank_free[v_bank] && !(s_want && s_head_bank == v_bank);
  assign v_grant          = vector.req_valid && vector.req_ready;

  // Next ready
  assign yield_d = (s_want && vector.req_valid && s_head_bank == v_bank) ||
                   (yield_q && vector.req_valid && !v_grant);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s_ready_q    <= 1'b1;
      yield_q      <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      s_ready_q    <= !(s_want && !s_grant) && !yield_d;
      yield_q      <= yield_d;
      skid_valid_q <= s_want && !s_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_accept) begin
      skid_q <= s_req;
    end
  end

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================
  // Stage 1 waits for the macro, stage 2 holds the row, answers and writes
  // back a read-modify-write.
  logic          s1_valid_q;
  logic          s2_valid_q;
  scalar_stage_t s1_q;
  scalar_stage_t s2_q;
  logic          v1_valid_q;
  logic          v2_valid_q;
  vector_stage_t v1_q;
  vector_stage_t v2_q;
  row_t          s2_row_q;
  row_t          v2_row_q;
  row_t          bank_rdata [N_BANKS];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      v1_valid_q <= 1'b0;
      v2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s_grant;
      s2_valid_q <= s1_valid_q;
      v1_valid_q <= v_grant;
      v2_valid_q <= v1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_grant) begin
      s1_q <= s_head;
    end
    if (s1_valid_q) begin
      s2_q     <= s1_q;
      s2_row_q <= bank_rdata[s1_q.bank];
    end
    if (v_grant) begin
      v1_q <= v_req;
    end
    if (v1_valid_q) begin
      v2_q <= v1_q;
      if (!v1_q.full) begin
        v2_row_q <= bank_rdata[v1_q.bank];
      end
    end
  end

  // ==========================================================================
  // Merge and atomics
  // ==========================================================================
  logic [DW_W-1:0] s2_old_dw;
  logic [DW_W-1:0] amo_mem;
  logic [DW_W-1:0] amo_operand;
  logic [DW_W-1:0] amo_result;
  logic [DW_W-1:0] s2_new_bytes;
  logic [DW_W-1:0] s2_new_dw;
  row_t            s2_merged;
  row_t            v2_merged;

  assign s2_old_dw   = s2_row_q[s2_q.lane*DW_W+:DW_W];
  assign amo_mem     = s2_q.upper ? {32'd0, s2_old_dw[63:32]} : s2_old_dw;
  assign amo_operand = s2_q.upper ? {32'd0, s2_q.wdata[63:32]} : s2_q.wdata;

  jv_amo_alu u_amo_alu (
      .op_i     (op_e'(5'(s2_q.op))),
      .word_i   (s2_q.word),
      .mem_i    (amo_mem),
      .operand_i(amo_operand),
      .result_o (amo_result)
  );

  // The word result sits in the lanes of its address; the mask keeps the other half
  always_comb begin
    if (s2_q.amo) begin
      s2_new_bytes = s2_q.word ? {2{amo_result[31:0]}} : amo_result;
    end else begin
      s2_new_bytes = s2_q.wdata;
    end
    for (int unsigned i = 0; i < DW_BYTES; i++) begin
      s2_new_dw[i*8+:8] = s2_q.wmask[i] ? s2_new_bytes[i*8+:8] : s2_old_dw[i*8+:8];
    end
  end

  always_comb begin
    s2_merged = s2_row_q;
    s2_merged[s2_q.lane*DW_W+:DW_W] = s2_new_dw;
  end

  always_comb begin
    for (int unsigned i = 0; i < ROW_BYTES; i++) begin
      v2_merged[i*8+:8] = v2_q.wmask[i] ? v2_q.wdata[i*8+:8] : v2_row_q[i*8+:8];
    end
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  logic                   s2_write;
  logic                   v2_write;
  logic     [N_BANKS-1:0] bank_en;
  logic     [N_BANKS-1:0] bank_we;
  row_sel_t               bank_addr [N_BANKS];
  row_t                   bank_wdata[N_BANKS];

  assign s2_write = rst_ni && s2_valid_q && s2_q.rmw;
  assign v2_write = rst_ni && v2_valid_q && v2_q.rmw;

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    logic s0_scalar;
    logic s0_vector;
    logic s2_scalar;
    logic s2_vector;

    assign s0_scalar = s_grant && (s_head_bank == bank_sel_t'(b));
    assign s0_vector = v_grant && (v_bank == bank_sel_t'(b));
    assign s2_scalar = s2_write && (s2_q.bank == bank_sel_t'(b));
    assign s2_vector = v2_write && (v2_q.bank == bank_sel_t'(b));

    // Busy marks are exclusive with stage 0 grants, so the port select is flat
    always_comb begin
      bank_en[b]    = s0_scalar || s0_vector || s2_scalar || s2_vector;
      bank_we[b]    = (s0_vector && v_req.full) || s2_scalar || s2_vector;
      bank_addr[b]  = s_head.row;
      bank_wdata[b] = v_req.wdata;
      if (s2_scalar) begin
        bank_addr[b]  = s2_q.row;
        bank_wdata[b] = s2_merged;
      end else if (s2_vector) begin
        bank_addr[b]  = v2_q.row;
        bank_wdata[b] = v2_merged;
      end else if (s0_vector) begin
        bank_addr[b] = v_req.row;
      end
    end

    jv_sram_sp #(
        .WORDS(TCM_ROWS),
        .WIDTH(ROW_W)
    ) u_sram (
        .clk_i  (clk_i),
        .en_i   (bank_en[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  always_comb begin
    for (int unsigned b = 0; b < N_BANKS; b++) begin
      busy_read_d[b] = (s_grant && s_head.rmw && s_head_bank == bank_sel_t'(b))
                       || (v_grant && v_req.rmw && v_bank == bank_sel_t'(b));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_read_q  <= '0;
      busy_write_q <= '0;
    end else begin
      busy_read_q  <= busy_read_d;
      busy_write_q <= busy_read_q;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================
  assign scalar.rsp_valid = rst_ni && s2_valid_q;
  assign scalar.rsp_rdata = s2_old_dw;
  assign vector.rsp_valid = rst_ni && v2_valid_q;
  assign vector.rsp_rdata = v2_row_q;

  // Sub-doubleword offsets and the vector size select nothing here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{scalar.req_addr[1:0], vector.req_addr[BANK_LSB-1:0],
                           vector.req_size, v2_q.full};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
