// ============================================================================
// jv_sys_wait.sv : Wait buffer for blocked tile DRAM requests
// ============================================================================

module jv_sys_wait (
    input logic clk_i,
    input logic rst_ni,

    // Request from the receiver
    input  logic                                      in_push_i,
    input  jv_sys_pkg::pkt_t                          in_pkt_i,
    input  logic             [jv_sys_pkg::LINE_W-1:0] in_line_i,
    input  logic                                      in_write_i,
    output logic                                      in_line_hit_o,
    output logic                                      full_o,

    // Oldest entry that may issue
    output logic             leave_valid_o,
    output jv_sys_pkg::pkt_t leave_pkt_o,
    input  logic             leave_i,

    // Order table and claims
    input logic              [ jv_sys_pkg::N_RD_SLOTS-1:0]                         tbl_rd_out_i,
    input logic              [ jv_sys_pkg::N_RD_SLOTS-1:0][jv_sys_pkg::LINE_W-1:0] tbl_rd_line_i,
    input logic              [ jv_sys_pkg::N_WR_SLOTS-1:0]                         tbl_wr_out_i,
    input logic              [ jv_sys_pkg::N_WR_SLOTS-1:0][jv_sys_pkg::LINE_W-1:0] tbl_wr_line_i,
    input logic              [ jv_sys_pkg::N_RD_SLOTS-1:0]                         tbl_rd_write_i,
    input logic              [ jv_sys_pkg::N_WR_SLOTS-1:0]                         tbl_wr_write_i,
    input logic              [ jv_sys_pkg::N_RD_SLOTS-1:0]                         in_rd_same_i,
    input logic              [ jv_sys_pkg::N_WR_SLOTS-1:0]                         in_wr_same_i,
    input logic              [jv_sys_pkg::N_DMA_SLOTS-1:0]                         dma_rd_claim_i,
    input logic              [jv_sys_pkg::N_DMA_SLOTS-1:0]                         dma_wr_claim_i,
    input jv_sys_pkg::span_t [jv_sys_pkg::N_DMA_SLOTS-1:0]                         dma_span_i,
    input logic              [      jv_sys_pkg::N_DMA-1:0]                         chan_claim_i,
    input logic              [      jv_sys_pkg::N_DMA-1:0]                         chan_to_dram_i,
    input logic              [      jv_sys_pkg::N_DMA-1:0][jv_sys_pkg::LINE_W-1:0] chan_first_i,
    input logic              [      jv_sys_pkg::N_DMA-1:0][jv_sys_pkg::LINE_W-1:0] chan_last_i
);

  import jv_sys_pkg::*;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [$clog2(N_WAIT)-1:0] entry_t;

  // ==========================================================================
  // Entries
  // ==========================================================================
  logic   [N_WAIT-1:0]                 valid_q;
  logic   [N_WAIT-1:0]                 write_q;
  logic   [N_WAIT-1:0]                 fresh_q;
  logic   [N_WAIT-1:0]                 left_q;
  logic   [N_WAIT-1:0]                 blocked_q;
  logic   [N_WAIT-1:0][    N_WAIT-1:0] older_q;
  logic   [N_WAIT-1:0][    N_WAIT-1:0] same_q;
  line_t                               line_q        [N_WAIT];
  pkt_t                                pkt_q         [N_WAIT];
  logic   [N_WAIT-1:0][N_RD_SLOTS-1:0] rd_same_q;
  logic   [N_WAIT-1:0][N_WR_SLOTS-1:0] wr_same_q;

  logic   [N_WAIT-1:0]                 in_same;
  logic   [N_WAIT-1:0]                 in_same_other;
  entry_t                              free_entry;
  entry_t                              leave_entry;
  logic   [N_WAIT-1:0]                 may_leave;
  logic   [N_WAIT-1:0]                 oldest;
  logic   [N_WAIT-1:0]                 blocked;
  logic   [ N_DMA-1:0]                 claim_q;
  logic                                claim_rise;

  always_comb begin
    for (int unsigned e = 0; e < N_WAIT; e++) begin
      in_same[e] = (line_q[e] == in_line_i);
    end
  end

  assign in_line_hit_o = |(in_same & valid_q);

  always_comb begin
    in_same_other             = in_same;
    in_same_other[free_entry] = 1'b0;
  end
  assign full_o = &valid_q;

  // Lowest free entry
  always_comb begin
    free_entry = '0;
    for (int e = N_WAIT - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        free_entry = entry_t'(e);
      end
    end
  end

  // ==========================================================================
  // Leave choice
  // ==========================================================================
  // The conditions of an entry come from the table of the previous cycle.
  // An entry therefore sits out the cycle after it was written and the cycle
  // after an older entry of its line left, and every entry sits out a cycle
  // in which a DMA transfer is accepted, until the new claim is registered.
  assign claim_rise = |(chan_claim_i & ~claim_q);

  always_comb begin
    for (int unsigned e = 0; e < N_WAIT; e++) begin
      may_leave[e] = valid_q[e] && !fresh_q[e] && !blocked_q[e] && !claim_rise
                     && !(|(older_q[e] & same_q[e] & valid_q))
                     && !(|(same_q[e] & left_q));
    end
    for (int unsigned e = 0; e < N_WAIT; e++) begin
      oldest[e] = may_leave[e] && !(|(older_q[e] & may_leave));
    end
  end

  // The packet is read by an AND-OR over the one-hot oldest entry
  always_comb begin
    leave_entry = '0;
    leave_pkt_o = '0;
    for (int unsigned e = 0; e < N_WAIT; e++) begin
      if (oldest[e]) begin
        leave_entry = entry_t'(e);
      end
      leave_pkt_o = leave_pkt_o | (pkt_q[e] & {$bits(pkt_t) {oldest[e]}});
    end
  end

  assign leave_valid_o = rst_ni && (|may_leave);

  // ==========================================================================
  // Order conditions
  // ==========================================================================
  // Every entry keeps which table slots hold its line, so only the DMA claims
  // are compared here. A slot written at issue takes the line of the
  // leaving entry or of the receiver's request, and an entry written in the
  // same cycle takes the receiver's compares against the table.
  logic leave_in_same;
  logic issue_in_same;

  assign leave_in_same = |(in_same & oldest);
  assign issue_in_same = !(|may_leave) || leave_in_same;

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < N_WAIT; e++) begin
      logic issue_same;
      issue_same = (|may_leave) ? (|(same_q[e] & oldest)) : in_same[e];
      for (int unsigned i = 0; i < N_RD_SLOTS; i++) begin
        if (in_push_i && free_entry == entry_t'(e)) begin
          rd_same_q[e][i] <= tbl_rd_write_i[i] ? issue_in_same : in_rd_same_i[i];
        end else if (tbl_rd_write_i[i]) begin
          rd_same_q[e][i] <= issue_same;
        end
      end
      for (int unsigned i = 0; i < N_WR_SLOTS; i++) begin
        if (in_push_i && free_entry == entry_t'(e)) begin
          wr_same_q[e][i] <= tbl_wr_write_i[i] ? issue_in_same : in_wr_same_i[i];
        end else if (tbl_wr_write_i[i]) begin
          wr_same_q[e][i] <= issue_same;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < N_WAIT; e++) begin
      blocked[e] = order_wait_match(
        line_q[e],
        write_q[e],
        tbl_rd_out_i & rd_same_q[e],
        tbl_wr_out_i & wr_same_q[e],
        dma_rd_claim_i,
        dma_wr_claim_i,
        dma_span_i,
        chan_claim_i,
        chan_to_dram_i,
        chan_first_i,
        chan_last_i
      );
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      fresh_q   <= '0;
      left_q    <= '0;
      blocked_q <= '0;
      older_q   <= '0;
      same_q    <= '0;
      claim_q   <= '0;
    end else begin
      fresh_q   <= '0;
      left_q    <= '0;
      blocked_q <= blocked;
      claim_q   <= chan_claim_i;

      if (leave_i) begin
        valid_q[leave_entry] <= 1'b0;
        left_q[leave_entry]  <= 1'b1;
      end

      // A new entry is younger than every entry held, and its line relation
      // to them stays fixed while it waits
      if (in_push_i) begin
        valid_q[free_entry] <= 1'b1;
        fresh_q[free_entry] <= 1'b1;
        older_q[free_entry] <= valid_q;
        same_q[free_entry]  <= in_same_other;
        for (int unsigned e = 0; e < N_WAIT; e++) begin
          older_q[e][free_entry] <= 1'b0;
          same_q[e][free_entry]  <= in_same_other[e];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_push_i) begin
      line_q[free_entry]  <= in_line_i;
      write_q[free_entry] <= in_write_i;
      pkt_q[free_entry]   <= in_pkt_i;
    end
  end

  // The table lines are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_lines;
  assign unused_lines = ^{tbl_rd_line_i, tbl_wr_line_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
