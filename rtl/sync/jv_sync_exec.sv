// ============================================================================
// jv_sync_exec.sv : Sync pending table, mailboxes and membership
// ============================================================================

module jv_sync_exec
  import jv_pkg::*;
  import jv_sync_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned N_PART  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests of tiles, one per cycle at most
    input logic     tile_valid_i,
    input tile_op_t tile_op_i,

    // Host mailbox accesses, taken in cycles without a tile request
    input  logic                  host_valid_i,
    output logic                  host_take_o,
    input  host_op_t              host_op_i,
    output logic                  host_done_o,
    output logic                  host_err_o,
    output logic     [WORD_W-1:0] host_data_o,

    // Partition controller sideband
    jv_sync_ctrl_if.sync ctrl,

    // Doorbells
    input  logic [N_TILES-1:0] tile_bell_i,
    output logic [N_TILES-1:0] bell_clear_o,
    output logic [N_TILES-1:0] ring_o,

    // Answers waiting for the response network
    output logic   [N_TILES-1:0] ready_o,
    output entry_t [N_TILES-1:0] entry_o,
    input  logic   [N_TILES-1:0] sent_i
);

  localparam int unsigned SEL_W = $clog2(N_PART);
  localparam int unsigned TILE_IW = (N_TILES > 1) ? $clog2(N_TILES) : 1;

  // ==========================================================================
  // Membership copy
  // ==========================================================================
  // The switch is applied two cycles after the registered epoch changes, so
  // a table that settles one cycle behind the epoch is still taken whole.
  logic   [N_TILES-1:0]              in_valid_q;
  logic   [N_TILES-1:0][ PART_W-1:0] in_part_q;
  logic   [N_TILES-1:0]              draining_q;
  epoch_t                            epoch_q;
  epoch_t                            epoch_d1_q;
  epoch_t                            epoch_d2_q;
  epoch_t                            ack_q;
  logic   [N_TILES-1:0]              mem_valid_q;
  logic   [N_TILES-1:0][ PART_W-1:0] mem_part_q;
  logic                              switch_now;
  logic   [N_TILES-1:0]              eff_valid;
  logic   [N_TILES-1:0][ PART_W-1:0] eff_part;
  logic   [ N_PART-1:0][N_TILES-1:0] members;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_valid_q  <= '1;
      in_part_q   <= '0;
      draining_q  <= '0;
      epoch_q     <= '0;
      epoch_d1_q  <= '0;
      epoch_d2_q  <= '0;
      ack_q       <= '0;
      mem_valid_q <= '1;
      mem_part_q  <= '0;
    end else begin
      in_valid_q <= ctrl.tile_valid[N_TILES-1:0];
      in_part_q  <= ctrl.tile_part[N_TILES-1:0];
      draining_q <= ctrl.draining[N_TILES-1:0];
      epoch_q    <= ctrl.epoch;
      epoch_d1_q <= epoch_q;
      epoch_d2_q <= epoch_d1_q;
      if (switch_now) begin
        mem_valid_q <= in_valid_q;
        mem_part_q  <= in_part_q;
        ack_q       <= epoch_d2_q;
      end
    end
  end

  assign switch_now     = (epoch_d2_q != ack_q);
  assign ctrl.ack_epoch = ack_q;

  // A partition number past the build's table is treated as no partition
  always_comb begin
    for (int unsigned t = 0; t < N_TILES; t++) begin
      eff_valid[t] = switch_now ? in_valid_q[t] : mem_valid_q[t];
      eff_part[t]  = switch_now ? in_part_q[t] : mem_part_q[t];
      if (32'(eff_part[t]) >= N_PART) begin
        eff_valid[t] = 1'b0;
      end
    end
    for (int unsigned p = 0; p < N_PART; p++) begin
      for (int unsigned t = 0; t < N_TILES; t++) begin
        members[p][t] = eff_valid[t] && (eff_part[t] == PART_W'(p));
      end
    end
  end

  // ==========================================================================
  // Request in execution
  // ==========================================================================
  entry_ctl_t [N_TILES-1:0]             entry_q;
  logic       [N_TILES-1:0][WORD_W-1:0] data_q;
  logic                                 a_valid;
  logic                                 a_host;
  logic       [TILE_IW-1:0]             a_tile;
  kind_e                                a_kind;
  logic       [  IDX_W-1:0]             a_index;
  logic       [ WORD_W-1:0]             a_data;
  logic       [ PART_W-1:0]             a_part;
  status_e                              a_status;
  logic                                 a_act;

  assign host_take_o = host_valid_i && !tile_valid_i;
  assign a_valid     = tile_valid_i || host_valid_i;
  assign a_host      = !tile_valid_i;
  assign a_tile      = TILE_IW'(tile_op_i.tile);
  assign a_kind      = a_host ? host_op_i.kind : tile_op_i.kind;
  assign a_index     = a_host ? host_op_i.index : tile_op_i.index;
  assign a_data      = a_host ? host_op_i.data : tile_op_i.data;
  assign a_part      = a_host ? host_op_i.part : eff_part[a_tile];

  always_comb begin
    a_status = ST_OK;
    if (!a_host) begin
      if (draining_q[a_tile]) begin
        a_status = ST_RETRY;
      end else if (!eff_valid[a_tile] || a_kind == K_ERROR) begin
        a_status = ST_ERR;
      end
    end
  end

  assign a_act = a_valid && (a_status == ST_OK);

  // ==========================================================================
  // Barriers
  // ==========================================================================
  logic [N_TILES-1:0]                 bar_parked;
  logic [N_TILES-1:0][    PART_W-1:0] bar_part;
  logic [N_TILES-1:0][     IDX_W-1:0] bar_index;
  logic [ N_PART-1:0][N_BARRIERS-1:0] bar_complete;
  logic [  GEN_W-1:0]                 bar_gen;
  logic                               arrive;
  logic [N_TILES-1:0]                 withdraw;

  assign arrive = a_act && !a_host && (a_kind == K_BARRIER);

  always_comb begin
    for (int unsigned t = 0; t < N_TILES; t++) begin
      bar_parked[t] = (entry_q[t].state == E_PARKED) && (entry_q[t].kind == K_BARRIER);
      bar_part[t]   = entry_q[t].part;
      bar_index[t]  = entry_q[t].index;
    end
  end

  jv_sync_barrier #(
      .N_TILES(N_TILES),
      .N_PART (N_PART)
  ) u_barrier (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .members_i     (members),
      .arrive_i      (arrive),
      .part_i        (a_part),
      .index_i       (a_index),
      .tile_i        (tile_op_i.tile),
      .parked_i      (bar_parked),
      .parked_part_i (bar_part),
      .parked_index_i(bar_index),
      .complete_o    (bar_complete),
      .gen_o         (bar_gen)
  );

  // ==========================================================================
  // Mailbox state
  // ==========================================================================
  logic [ N_PART-1:0][N_MAILBOXES-1:0][ SLOT_W-1:0] head_q;
  logic [ N_PART-1:0][N_MAILBOXES-1:0][COUNT_W-1:0] count_q;
  logic [ SLOT_W-1:0]                               m_head;
  logic [COUNT_W-1:0]                               m_count;
  logic [N_TILES-1:0]                               recv_cand;
  logic [N_TILES-1:0]                               send_cand;
  logic [N_TILES-1:0]                               refill_hit;
  logic                                             is_send;
  logic                                             is_recv;
  logic                                             send_full;
  logic                                             send_hand;
  logic                                             send_write;
  logic                                             recv_empty;
  logic                                             recv_take;
  logic                                             recv_refill;

  assign m_head  = head_q[a_part[SEL_W-1:0]][a_index];
  assign m_count = count_q[a_part[SEL_W-1:0]][a_index];

  always_comb begin
    for (int unsigned t = 0; t < N_TILES; t++) begin
      logic same_box;
      same_box      = (entry_q[t].part == a_part) && (entry_q[t].index == a_index);
      recv_cand[t]  = same_box && entry_q[t].state == E_PARKED && entry_q[t].kind == K_RECV;
      send_cand[t]  = same_box && entry_q[t].state == E_PARKED && entry_q[t].kind == K_SEND;
      refill_hit[t] = same_box && entry_q[t].state == E_REFILL && entry_q[t].slot == m_head;
    end
  end

  assign is_send     = a_act && (a_kind == K_SEND);
  assign is_recv     = a_act && (a_kind == K_RECV);
  assign send_full   = is_send && (m_count == COUNT_W'(MBOX_DEPTH));
  assign send_hand   = is_send && (m_count == '0) && (recv_cand != '0);
  assign send_write  = is_send && !send_full && !send_hand;
  assign recv_empty  = is_recv && (m_count == '0);
  assign recv_take   = is_recv && (m_count != '0);
  assign recv_refill = recv_take && (m_count == COUNT_W'(MBOX_DEPTH)) && (send_cand != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (send_write) begin
        count_q[a_part[SEL_W-1:0]][a_index] <= m_count + 1'b1;
      end
      if (recv_take) begin
        head_q[a_part[SEL_W-1:0]][a_index] <= m_head + 1'b1;
        if (!recv_refill) begin
          count_q[a_part[SEL_W-1:0]][a_index] <= m_count - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Parked tile choice
  // ==========================================================================
  logic [N_TILES-1:0] recv_grant;
  logic [N_TILES-1:0] send_grant;
  logic [TILE_IW-1:0] recv_grant_idx;
  logic [TILE_IW-1:0] send_grant_idx;
  logic               recv_grant_valid;
  logic               send_grant_valid;

  jv_rr_arb #(
      .N(N_TILES)
  ) u_recv_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (recv_cand),
      .advance_i    (send_hand),
      .grant_o      (recv_grant),
      .grant_idx_o  (recv_grant_idx),
      .grant_valid_o(recv_grant_valid)
  );

  jv_rr_arb #(
      .N(N_TILES)
  ) u_send_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (send_cand),
      .advance_i    (recv_refill),
      .grant_o      (send_grant),
      .grant_idx_o  (send_grant_idx),
      .grant_valid_o(send_grant_valid)
  );

  // ==========================================================================
  // Mailbox storage
  // ==========================================================================
  // One 64-bit word per row of a 256x256 macro. The RAM wrapper has no
  // narrower macro, and a packed row would need a read-modify-write because
  // the macro has no write mask. A refill (the word of a parked send) is
  // written in the next cycle the request path leaves the port free, and a
  // receive that reaches its slot first takes it from the pending table.
  localparam int unsigned RAM_WORDS = 256;
  localparam int unsigned RAM_WIDTH = 256;

  logic [  N_TILES-1:0] refill_pend;
  logic [  N_TILES-1:0] refill_pick;
  logic                 refill_write;
  logic                 ram_en;
  logic                 ram_we;
  logic [   RAM_AW-1:0] ram_addr;
  logic [   WORD_W-1:0] ram_wdata;
  logic [RAM_WIDTH-1:0] ram_rdata;

  always_comb begin
    for (int unsigned t = 0; t < N_TILES; t++) begin
      refill_pend[t] = (entry_q[t].state == E_REFILL);
    end
  end

  assign refill_pick  = refill_pend & (~refill_pend + 1'b1);
  assign refill_write = (refill_pend != '0) && !send_write && !recv_take;

  // The refill write and the receive bypass never share a cycle, so one
  // selector over the pending data serves both
  logic [N_TILES-1:0] held_sel;
  logic [ WORD_W-1:0] held_data;
  logic [ RAM_AW-1:0] held_addr;

  assign held_sel = recv_take ? refill_hit : refill_pick;

  always_comb begin
    held_data = '0;
    held_addr = '0;
    for (int unsigned t = 0; t < N_TILES; t++) begin
      held_data |= held_sel[t] ? data_q[t] : '0;
      held_addr |= held_sel[t] ? {entry_q[t].part, entry_q[t].index, entry_q[t].slot} : '0;
    end
  end

  always_comb begin
    ram_en    = send_write || recv_take || refill_write;
    ram_we    = !recv_take;
    ram_addr  = {a_part, a_index, m_head};
    ram_wdata = a_data;
    if (send_write) begin
      ram_addr = {a_part, a_index, SLOT_W'(m_head + SLOT_W'(m_count))};
    end else if (!recv_take) begin
      ram_addr  = held_addr;
      ram_wdata = held_data;
    end
  end

  jv_sram_sp #(
      .WORDS(RAM_WORDS),
      .WIDTH(RAM_WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(RAM_WIDTH'(ram_wdata)),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Read stage
  // ==========================================================================
  logic               b_valid_q;
  logic               b_host_q;
  logic [TILE_IW-1:0] b_tile_q;
  logic               b_bypass_q;
  logic [ WORD_W-1:0] b_bypass_data_q;
  logic [ WORD_W-1:0] b_data;
  logic               hb_valid_q;
  logic               hb_err_q;
  logic               hb_recv_q;
  logic [ WORD_W-1:0] hb_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_valid_q  <= 1'b0;
      hb_valid_q <= 1'b0;
    end else begin
      b_valid_q  <= recv_take;
      hb_valid_q <= host_take_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (recv_take) begin
      b_host_q        <= a_host;
      b_tile_q        <= a_tile;
      b_bypass_q      <= (refill_hit != '0);
      b_bypass_data_q <= held_data;
    end
    if (host_take_o) begin
      hb_err_q  <= (send_full || recv_empty);
      hb_recv_q <= recv_take;
      hb_data_q <= mbox_status(m_count);
    end
  end

  assign b_data      = b_bypass_q ? b_bypass_data_q : ram_rdata[WORD_W-1:0];
  assign host_done_o = hb_valid_q;
  assign host_err_o  = hb_err_q;
  assign host_data_o = hb_recv_q ? b_data : hb_data_q;

  // ==========================================================================
  // Pending table
  // ==========================================================================
  logic [N_TILES-1:0] served;

  always_comb begin
    for (int unsigned t = 0; t < N_TILES; t++) begin
      logic bar_done;
      bar_done = 1'b0;
      if (32'(entry_q[t].part) < N_PART) begin
        bar_done = bar_complete[entry_q[t].part[SEL_W-1:0]][entry_q[t].index]
                   && members[entry_q[t].part[SEL_W-1:0]][t];
      end
      served[t] = 1'b0;
      case (entry_q[t].kind)
        K_BARRIER: served[t] = bar_done;
        K_RECV:    served[t] = send_hand && recv_grant[t];
        K_SEND:    served[t] = recv_refill && send_grant[t];
        default:   served[t] = 1'b0;
      endcase
      withdraw[t] = (entry_q[t].state == E_PARKED) && !served[t]
                    && (draining_q[t] || (switch_now
                        && !(in_valid_q[t] && in_part_q[t] == entry_q[t].part)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < N_TILES; t++) begin
        entry_q[t].state <= E_IDLE;
        entry_q[t].kind  <= K_ERROR;
        entry_q[t].part  <= '0;
        entry_q[t].index <= '0;
        entry_q[t].slot  <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < N_TILES; t++) begin
        if (a_valid && !a_host && a_tile == TILE_IW'(t)) begin
          entry_q[t].kind   <= a_kind;
          entry_q[t].part   <= a_part;
          entry_q[t].index  <= a_index;
          entry_q[t].tag    <= tile_op_i.tag;
          entry_q[t].status <= a_status;
          entry_q[t].state  <= E_READY;
          if (a_status == ST_OK) begin
            unique case (a_kind)
              K_BARRIER: begin
                if (!bar_complete[a_part[SEL_W-1:0]][a_index]) begin
                  entry_q[t].state <= E_PARKED;
                end
              end
              K_SEND: begin
                if (send_full) begin
                  entry_q[t].state <= E_PARKED;
                end
              end
              K_RECV: begin
                entry_q[t].state <= recv_empty ? E_PARKED : E_RDATA;
              end
              default: entry_q[t].state <= E_READY;
            endcase
          end
        end else if (b_valid_q && !b_host_q && b_tile_q == TILE_IW'(t)) begin
          entry_q[t].state <= E_READY;
        end else if (sent_i[t]) begin
          entry_q[t].state <= E_IDLE;
        end else if (entry_q[t].state == E_PARKED && served[t]) begin
          if (entry_q[t].kind == K_SEND) begin
            entry_q[t].slot  <= m_head;
            entry_q[t].state <= E_REFILL;
          end else begin
            entry_q[t].status <= ST_OK;
            entry_q[t].state  <= E_READY;
          end
        end else if (withdraw[t]) begin
          entry_q[t].status <= ST_RETRY;
          entry_q[t].state  <= E_READY;
        end else if (entry_q[t].state == E_REFILL
                     && ((refill_write && refill_pick[t]) || (recv_take && refill_hit[t]))) begin
          entry_q[t].state <= E_READY;
        end
      end
    end
  end

  // ==========================================================================
  // Pending data
  // ==========================================================================
  // One value bus per cycle from the request in execution, which is also the
  // word a send hands to a parked receive. Answers other than load data are
  // zeroed at the sender, so withdrawals leave the data alone.
  logic [WORD_W-1:0] a_value;

  always_comb begin
    unique case (a_kind)
      K_BARRIER: a_value = WORD_W'(GEN_W'(bar_gen + 1'b1));
      K_STATUS:  a_value = mbox_status(m_count);
      K_BELL_RD: a_value = WORD_W'(tile_bell_i[a_tile]);
      default:   a_value = a_data;
    endcase
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < N_TILES; t++) begin
      if (b_valid_q && !b_host_q && b_tile_q == TILE_IW'(t)) begin
        data_q[t] <= b_data;
      end else if ((a_valid && !a_host && a_tile == TILE_IW'(t))
                   || (send_hand && recv_grant[t])) begin
        data_q[t] <= a_value;
      end
    end
  end

  // ==========================================================================
  // Doorbells and outputs
  // ==========================================================================
  always_comb begin
    bell_clear_o = '0;
    ring_o       = '0;
    if (a_act && !a_host && a_kind == K_BELL_RD) begin
      bell_clear_o[a_tile] = 1'b1;
    end
    if (a_act && !a_host && a_kind == K_BELL_WR) begin
      ring_o[a_tile] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < N_TILES; t++) begin
      ready_o[t] = (entry_q[t].state == E_READY);
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < N_TILES; t++) begin
      entry_o[t].ctl  = entry_q[t];
      entry_o[t].data = data_q[t];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl.tile_valid, ctrl.tile_part, ctrl.draining, ram_rdata,
                         tile_op_i.tile, recv_grant_idx, send_grant_idx, recv_grant_valid,
                         send_grant_valid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
