// ============================================================================
// jv_core_fetch.sv : F1 and F2 fetch stages with branch history
// ============================================================================

module jv_core_fetch
  import jv_pkg::*;
  import jv_core_pkg::*;
#(
    parameter int unsigned N_PMP     = 8,
    parameter logic [63:0] RESET_PC  = 64'h0000_0000_8000_0000
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Only the window fields are used; partition id and bank list are the NI's
    /* verilator lint_off UNUSEDSIGNAL */
    input  part_cfg_t              cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [N_PMP-1:0][7:0]  pmp_cfg_i,
    input  logic [N_PMP-1:0][53:0] pmp_addr_i,
    input  logic                   priv_m_i,

    // Control from the pipeline
    input  logic                   redirect_i,
    input  logic [63:0]            redirect_pc_i,
    input  logic                   hold_i,
    input  logic                   d_ready_i,
    input  logic                   flush_all_i,

    // Instruction towards D
    output logic                   f2_valid_o,
    output logic                   f2_busy_o,
    output logic [63:0]            f2_pc_o,
    output logic [31:0]            f2_instr_o,
    output logic                   f2_fault_o,
    output logic [1:0]             f2_counter_o,
    output logic                   refill_busy_o,
    output logic [63:0]            f1_pc_o,

    // Branch history update from X
    input  logic                   bht_update_i,
    // The table is indexed by pc[10:2]
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [63:0]            bht_pc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   bht_taken_i,

    // Whole-cache invalidate
    input  logic                   inval_req_i,
    output logic                   inval_ack_o,

    jv_mem_if.requester            imem
);

  // ==========================================================================
  // F1: program counter, checks and lookup
  // ==========================================================================
  logic [63:0] pc_f1_q;
  logic        f1_window_ok;
  logic        f1_pmp_ok;
  logic [1:0]  f1_hit_way;
  logic        f1_go;
  logic        sram_busy;
  logic [27:0] shared_limit;
  logic [30:0] dram_limit;

  always_comb begin
    shared_limit = '1;
    for (int b = 0; b < 5; b++) begin
      if (cfg_i.bank_log2 == 3'(b)) begin
        shared_limit = ~((28'd1 << (17 + b)) - 28'd1);
      end
    end
    if (cfg_i.dram_log2 >= 5'd31) begin
      dram_limit = '0;
    end else begin
      dram_limit = ~((31'd1 << cfg_i.dram_log2) - 31'd1);
    end
  end

  // Fetch is allowed from the shared and DRAM windows only
  assign f1_window_ok = (pc_f1_q[63:32] == '0) && cfg_i.valid &&
                        ((pc_f1_q[31:28] == SMEM_BASE[31:28] && cfg_i.bank_log2 <= 3'd4 &&
                          (pc_f1_q[27:0] & shared_limit) == '0) ||
                         (cfg_i.dram_en && pc_f1_q[31] && (pc_f1_q[30:0] & dram_limit) == '0));

  jv_pmp_check #(
      .N_ENTRIES  (N_PMP),
      .ONE_GRANULE(1'b1)
  ) u_pmp (
      .cfg_i   (pmp_cfg_i),
      .addr_i  (pmp_addr_i),
      .priv_m_i(priv_m_i),
      .lo_i    ({pc_f1_q[63:2], 2'b00}),
      .hi_i    ({pc_f1_q[63:2], 2'b11}),
      .need_r_i(1'b0),
      .need_w_i(1'b0),
      .need_x_i(1'b1),
      .ok_o    (f1_pmp_ok)
  );

  // ==========================================================================
  // Branch history table
  // ==========================================================================
  localparam int unsigned BHT_ENTRIES = 512;

  logic [1:0] bht_q [BHT_ENTRIES];
  logic [1:0] f1_counter;
  logic [8:0] update_index;

  assign f1_counter   = bht_q[pc_f1_q[10:2]];
  assign update_index = bht_pc_i[10:2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < BHT_ENTRIES; i++) begin
        bht_q[i] <= 2'b01;
      end
    end else if (bht_update_i) begin
      if (bht_taken_i && bht_q[update_index] != 2'b11) begin
        bht_q[update_index] <= bht_q[update_index] + 2'd1;
      end else if (!bht_taken_i && bht_q[update_index] != 2'b00) begin
        bht_q[update_index] <= bht_q[update_index] - 2'd1;
      end
    end
  end

  // ==========================================================================
  // F2: way select and miss handling
  // ==========================================================================
  logic        f2_valid_q;
  logic [63:0] f2_pc_q;
  logic [1:0]  f2_hit_way_q;
  logic        f2_fault_q;
  logic [1:0]  f2_counter_q;
  logic        f2_hit;
  logic        f2_miss;
  logic        f2_filled;
  logic        f2_error;
  logic        f2_replay;
  logic        f2_deliver;
  logic        f2_move;
  logic        refill_start;
  logic        refill_busy;
  logic        write_allow;

  assign f2_hit       = (f2_hit_way_q != 2'b00);
  assign f2_miss      = f2_valid_q && !f2_fault_q && !f2_hit;
  assign f2_replay    = f2_miss && f2_filled && !f2_error;
  assign refill_start = f2_miss && !f2_filled && !f2_error && !refill_busy && !redirect_i;
  assign f2_deliver   = f2_valid_q && (f2_hit || f2_fault_q || f2_error);
  assign f2_move      = f2_deliver && d_ready_i;

  // F1 advances into F2 once F2 is free and the macro port is not filling
  assign f1_go = !hold_i && !sram_busy && !f2_replay && (!f2_valid_q || f2_move);

  // Refill writes wait while F2 holds a hit that D has not taken, because
  // the macro output must stay stable until then.
  assign write_allow = !(f2_valid_q && f2_hit && !f2_move);

  // Next F1 address, which also starts the tag read one cycle ahead
  logic [63:0] pc_f1_d;

  always_comb begin
    if (redirect_i) begin
      pc_f1_d = redirect_pc_i;
    end else if (f2_replay) begin
      pc_f1_d = f2_pc_q;
    end else if (f1_go) begin
      pc_f1_d = pc_f1_q + 64'd4;
    end else begin
      pc_f1_d = pc_f1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pc_f1_q      <= RESET_PC;
      f2_valid_q   <= 1'b0;
      f2_pc_q      <= '0;
      f2_hit_way_q <= '0;
      f2_fault_q   <= 1'b0;
      f2_counter_q <= '0;
    end else begin
      pc_f1_q <= pc_f1_d;
      if (redirect_i) begin
        f2_valid_q <= 1'b0;
      end else if (f2_replay) begin
        f2_valid_q <= 1'b0;
      end else if (f1_go) begin
        f2_valid_q   <= 1'b1;
        f2_pc_q      <= pc_f1_q;
        f2_hit_way_q <= (f1_window_ok && f1_pmp_ok) ? f1_hit_way : 2'b00;
        f2_fault_q   <= !(f1_window_ok && f1_pmp_ok);
        f2_counter_q <= f1_counter;
      end else if (f2_move) begin
        f2_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Instruction cache
  // ==========================================================================
  logic [31:0] f2_instr;

  jv_core_icache u_icache (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .f0_addr_i     (pc_f1_d[31:0]),
      .f1_addr_i     (pc_f1_q[31:0]),
      .f1_read_i     (f1_go && !redirect_i),
      .f1_hit_way_o  (f1_hit_way),
      .sram_busy_o   (sram_busy),
      .f2_addr_i     (f2_pc_q[31:0]),
      .f2_hit_way_i  (f2_hit_way_q),
      .f2_instr_o    (f2_instr),
      .f2_filled_o   (f2_filled),
      .f2_error_o    (f2_error),
      .f2_hit_use_i  (f2_move && f2_hit),
      .f2_error_use_i(f2_move && !f2_hit && !f2_fault_q),
      .refill_start_i(refill_start),
      .write_allow_i (write_allow),
      .refill_busy_o (refill_busy),
      .flush_all_i   (flush_all_i),
      .inval_req_i   (inval_req_i),
      .inval_ack_o   (inval_ack_o),
      .imem          (imem)
  );

  assign f2_valid_o    = f2_deliver && !redirect_i;
  assign f2_busy_o     = f2_valid_q;
  assign f2_pc_o       = f2_pc_q;
  assign f2_instr_o    = f2_instr;
  assign f2_fault_o    = f2_fault_q || !f2_hit;
  assign f2_counter_o  = f2_counter_q;
  assign refill_busy_o = refill_busy;
  assign f1_pc_o       = pc_f1_q;

endmodule
