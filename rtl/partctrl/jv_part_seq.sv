// ============================================================================
// jv_part_seq.sv : Commit sequencer and active partition table
// ============================================================================

module jv_part_seq
  import jv_pkg::*;
#(
    parameter int unsigned N_TILES      = 16,
    parameter int unsigned N_PART       = 8,
    parameter int unsigned N_DMA        = 4,
    parameter int unsigned RESET_CYCLES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Register block
    input  logic                                    commit_i,
    input  logic                                    abort_i,
    input  part_cfg_t    [ N_PART-1:0]              shadow_part_i,
    input  logic         [ N_PART-1:0][N_TILES-1:0] shadow_members_i,
    input  logic         [N_TILES-1:0][        1:0] shadow_pwr_i,
    input  logic         [N_TILES-1:0]              shadow_action_i,
    input  logic         [N_TILES-1:0]              shadow_reset_i,
    input  logic         [       15:0]              drain_timeout_i,
    input  logic         [       15:0]              pwr_timeout_i,
    output logic                                    busy_o,
    output logic                                    ack_wait_o,
    output part_result_e                            result_o,
    output logic                                    reset_clear_o,
    output logic         [N_TILES-1:0]              halt_set_o,
    output logic         [N_TILES-1:0]              restart_o,

    // Validation
    output logic                             check_start_o,
    input  logic                             check_done_i,
    input  logic                             check_ok_i,
    input  logic [N_PART-1:0][MAX_NODES-1:0] bank_set_i,

    // Registered receiver state
    input epoch_t [N_TILES-1:0]             tile_ack_i,
    input epoch_t [N_TILES-1:0]             bank_ack_i,
    input epoch_t                           sys_ack_i,
    input epoch_t                           sync_ack_i,
    input logic   [N_TILES-1:0]             tile_quiesced_i,
    input logic   [  N_DMA-1:0]             dma_idle_i,
    input logic   [  N_DMA-1:0][PART_W-1:0] dma_part_i,
    input logic   [N_TILES-1:0]             pwr_ack_i,
    input logic   [N_TILES-1:0]             rst_hold_i,

    // Active table
    output part_cfg_t  [ N_PART-1:0]              active_part_o,
    output logic       [ N_PART-1:0][N_TILES-1:0] active_members_o,
    output pwr_state_e [N_TILES-1:0]              active_pwr_o,
    output logic       [N_TILES-1:0]              active_action_o,
    output epoch_t                                epoch_o,

    // Sideband outputs
    output tile_cfg_t [N_TILES-1:0]             tile_cfg_o,
    output logic      [N_TILES-1:0]             quiesce_o,
    output logic      [N_TILES-1:0]             clk_en_o,
    output logic      [N_TILES-1:0]             iso_o,
    output logic      [N_TILES-1:0]             tile_rst_o,
    output logic      [N_TILES-1:0]             pwr_req_o,
    output bank_cfg_t [N_TILES-1:0]             bank_cfg_o,
    output logic      [N_TILES-1:0]             sync_valid_o,
    output logic      [N_TILES-1:0][PART_W-1:0] sync_part_o,
    output logic      [N_TILES-1:0]             draining_o,
    output logic      [  N_DMA-1:0]             dma_hold_o,
    output logic      [N_TILES-1:0]             affected_o,
    output logic      [        1:0]             irq_o
);

  localparam int unsigned PART_IDX_W = $clog2(N_PART);
  localparam int unsigned BANK_LOG2 = $clog2(N_TILES);

  // Both ends of every sideband are registered, so an acknowledge read here
  // reflects the configuration driven ACK_SETTLE cycles earlier at the latest.
  localparam int unsigned ACK_SETTLE = 4;
  // Sideband round trip plus one: quiesced and dma_idle older than this may
  // still describe the tile before the last release.
  localparam int unsigned QUIESCE_RT = 6;
  localparam int unsigned SHORT_W = 5;

  typedef enum logic [4:0] {
    S_BOOT        = 5'd0,
    S_IDLE        = 5'd1,
    S_CHECK       = 5'd2,
    S_CLASSIFY    = 5'd3,
    S_PWR_UP      = 5'd4,
    S_PWR_WAIT    = 5'd5,
    S_QUIESCE     = 5'd6,
    S_DRAIN       = 5'd7,
    S_ABORT       = 5'd8,
    S_SWITCH      = 5'd9,
    S_ACK         = 5'd10,
    S_RELEASE     = 5'd11,
    S_GATE_CLK    = 5'd12,
    S_GATE_ISO    = 5'd13,
    S_GATE_REQ    = 5'd14,
    S_GATE_WAIT   = 5'd15,
    S_RESULT      = 5'd16,
    S_BUSY_GAP    = 5'd17,
    S_BUSY_REPORT = 5'd18
  } seq_state_e;

  // ==========================================================================
  // Reset table
  // ==========================================================================
  function automatic part_cfg_t reset_entry(int unsigned p);
    part_cfg_t entry;
    entry      = '0;
    entry.part = PART_W'(p);
    if (p == 0) begin
      entry.valid     = 1'b1;
      entry.bank_log2 = 3'(BANK_LOG2);
      for (int unsigned b = 0; b < N_TILES; b++) begin
        entry.bank_list[b] = BANK_W'(b);
      end
      entry.dram_en   = 1'b1;
      entry.dram_base = RESET_DRAM_BASE;
      entry.dram_log2 = RESET_DRAM_LOG2;
    end
    return entry;
  endfunction

  // Entries are compared on what a receiver uses: list entries past the
  // bank count are ignored
  function automatic part_cfg_t normalize(part_cfg_t entry);
    part_cfg_t result;
    result = entry;
    for (int unsigned i = 0; i < MAX_NODES; i++) begin
      if (i >= (32'd1 << entry.bank_log2)) begin
        result.bank_list[i] = '0;
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  seq_state_e                               state_q;

  part_cfg_t    [  N_PART-1:0]              part_q;
  logic         [  N_PART-1:0][N_TILES-1:0] members_q;
  logic         [ N_TILES-1:0]              member_q;
  logic         [ N_TILES-1:0][ PART_W-1:0] tile_part_q;
  pwr_state_e   [ N_TILES-1:0]              pwr_q;
  logic         [ N_TILES-1:0]              action_q;
  logic         [ N_TILES-1:0]              bank_owned_q;
  logic         [ N_TILES-1:0][ PART_W-1:0] bank_owner_q;
  epoch_t                                   epoch_q;

  // Classification of the running commit
  logic         [ N_TILES-1:0]              affected_q;
  logic         [ N_TILES-1:0]              stop_q;
  logic         [ N_TILES-1:0]              wake_power_q;
  logic         [ N_TILES-1:0]              wake_clock_q;
  logic         [ N_TILES-1:0]              reset_req_q;
  logic         [ N_TILES-1:0]              gate_clock_q;
  logic         [ N_TILES-1:0]              gate_power_q;
  logic         [ N_TILES-1:0]              await_tile_q;
  logic         [ N_TILES-1:0]              release_q;
  logic         [ N_TILES-1:0]              new_member_q;
  logic         [ N_TILES-1:0][ PART_W-1:0] new_part_q;
  logic         [ N_TILES-1:0]              bank_change_q;
  logic         [ N_TILES-1:0]              new_owned_q;
  logic         [ N_TILES-1:0][ PART_W-1:0] new_owner_q;
  logic         [   N_DMA-1:0]              dma_affected_q;

  // Outputs
  tile_cfg_t    [ N_TILES-1:0]              tile_cfg_q;
  bank_cfg_t    [ N_TILES-1:0]              bank_cfg_q;
  logic         [ N_TILES-1:0]              quiesce_q;
  logic         [ N_TILES-1:0]              draining_q;
  logic         [ N_TILES-1:0]              clk_en_q;
  logic         [ N_TILES-1:0]              iso_q;
  logic         [ N_TILES-1:0]              rst_q;
  logic         [ N_TILES-1:0]              req_q;
  logic         [ N_TILES-1:0]              sync_valid_q;
  logic         [   N_DMA-1:0]              dma_hold_q;

  // Counters and flags
  logic         [        15:0]              timer_q;
  logic         [ SHORT_W-1:0]              short_q;
  logic         [ SHORT_W-1:0]              reset_cnt_q;
  logic         [PART_IDX_W:0]              deliver_q;
  logic                                     busy_pend_q;
  logic                                     boot_commit_q;
  logic                                     abort_pend_q;
  part_result_e                             result_q;
  part_result_e                             outcome_q;
  logic         [         1:0]              irq_q;
  logic                                     reset_clear_q;
  logic         [ N_TILES-1:0]              halt_set_q;
  logic         [ N_TILES-1:0]              restart_q;

  // ==========================================================================
  // Shadow table seen per tile and per bank
  // ==========================================================================
  logic         [ N_TILES-1:0]              sh_member;
  logic         [ N_TILES-1:0][ PART_W-1:0] sh_part;
  logic         [ N_TILES-1:0]              sh_owned;
  logic         [ N_TILES-1:0][ PART_W-1:0] sh_owner;
  logic         [  N_PART-1:0]              part_change;

  always_comb begin
    sh_member = '0;
    sh_part   = '0;
    sh_owned  = '0;
    sh_owner  = '0;
    for (int unsigned p = 0; p < N_PART; p++) begin
      for (int unsigned t = 0; t < N_TILES; t++) begin
        if (shadow_members_i[p][t]) begin
          sh_member[t] = 1'b1;
          sh_part[t]   = PART_W'(p);
        end
        if (bank_set_i[p][t]) begin
          sh_owned[t] = 1'b1;
          sh_owner[t] = PART_W'(p);
        end
      end
    end
  end

  for (genvar p = 0; p < N_PART; p++) begin : g_change
    part_cfg_t old_entry;
    part_cfg_t new_entry;
    assign old_entry = normalize(part_q[p]);
    assign new_entry = normalize(shadow_part_i[p]);
    assign part_change[p] = (old_entry.valid != new_entry.valid)
                            || (new_entry.valid && (old_entry != new_entry));
  end

  logic [N_TILES-1:0] class_affected;
  logic [  N_DMA-1:0] class_dma;

  always_comb begin
    for (int unsigned t = 0; t < N_TILES; t++) begin
      class_affected[t] = (member_q[t] != sh_member[t])
                          || (sh_member[t] && tile_part_q[t] != sh_part[t])
                          || (pwr_q[t] != pwr_state_e'(shadow_pwr_i[t]))
                          || shadow_reset_i[t]
                          || (member_q[t] && part_change[PART_IDX_W'(tile_part_q[t])])
                          || (sh_member[t] && part_change[PART_IDX_W'(sh_part[t])]);
    end
    for (int unsigned c = 0; c < N_DMA; c++) begin
      class_dma[c] = (32'(dma_part_i[c]) < N_PART) && part_change[PART_IDX_W'(dma_part_i[c])];
    end
  end

  // ==========================================================================
  // Acknowledges and next epoch
  // ==========================================================================
  logic                 acked;
  logic                 search_start;
  logic                 search_done;
  epoch_t               next_epoch;
  logic   [N_TILES-1:0] tile_wait;
  logic   [N_TILES-1:0] bank_wait;
  logic                 booting;

  assign booting   = (state_q == S_BOOT);
  assign tile_wait = booting ? ~(rst_q | rst_hold_i) : (await_tile_q & ~(rst_q | rst_hold_i));
  assign bank_wait = booting ? '1 : bank_change_q;

  jv_part_ack #(
      .N_TILES(N_TILES)
  ) u_ack (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_ack_i    (tile_ack_i),
      .bank_ack_i    (bank_ack_i),
      .sys_ack_i     (sys_ack_i),
      .sync_ack_i    (sync_ack_i),
      .tile_wait_i   (tile_wait),
      .bank_wait_i   (bank_wait),
      .epoch_i       (epoch_q),
      .acked_o       (acked),
      .search_start_i(search_start),
      .search_done_o (search_done),
      .next_epoch_o  (next_epoch)
  );

  assign search_start = (state_q == S_CLASSIFY);

  // ==========================================================================
  // Step conditions
  // ==========================================================================
  logic drained;
  logic powered_up;
  logic gated;
  logic timer_out;
  logic delivered;

  assign drained    = (short_q == '0) && search_done
                      && ((stop_q & ~tile_quiesced_i) == '0)
                      && ((dma_affected_q & ~dma_idle_i) == '0);
  assign powered_up = (wake_power_q & pwr_ack_i) == '0;
  assign gated = (gate_power_q & ~pwr_ack_i) == '0;
  assign timer_out = (timer_q == '0);
  assign delivered = (32'(deliver_q) >= N_PART) && (reset_cnt_q == '0) && (short_q == '0);

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= S_BOOT;
      for (int unsigned p = 0; p < N_PART; p++) begin
        part_q[p]    <= reset_entry(p);
        members_q[p] <= (p == 0) ? '1 : '0;
      end
      member_q       <= '1;
      tile_part_q    <= '0;
      pwr_q          <= {N_TILES{PWR_ON}};
      action_q       <= '0;
      bank_owned_q   <= '1;
      bank_owner_q   <= '0;
      epoch_q        <= '0;
      affected_q     <= '0;
      stop_q         <= '0;
      wake_power_q   <= '0;
      wake_clock_q   <= '0;
      reset_req_q    <= '0;
      gate_clock_q   <= '0;
      gate_power_q   <= '0;
      await_tile_q   <= '0;
      release_q      <= '0;
      new_member_q   <= '0;
      new_part_q     <= '0;
      bank_change_q  <= '0;
      new_owned_q    <= '0;
      new_owner_q    <= '0;
      dma_affected_q <= '0;
      for (int unsigned t = 0; t < N_TILES; t++) begin
        tile_cfg_q[t].part  <= reset_entry(0);
        tile_cfg_q[t].epoch <= '0;
        bank_cfg_q[t].owned <= 1'b1;
        bank_cfg_q[t].owner <= '0;
        bank_cfg_q[t].epoch <= '0;
      end
      quiesce_q     <= '0;
      draining_q    <= '0;
      clk_en_q      <= '1;
      iso_q         <= '0;
      rst_q         <= '0;
      req_q         <= '0;
      sync_valid_q  <= '1;
      dma_hold_q    <= '0;
      timer_q       <= '0;
      short_q       <= SHORT_W'(ACK_SETTLE);
      reset_cnt_q   <= '0;
      deliver_q     <= '0;
      busy_pend_q   <= 1'b0;
      boot_commit_q <= 1'b0;
      abort_pend_q  <= 1'b0;
      result_q      <= PRES_OK;
      outcome_q     <= PRES_OK;
      irq_q         <= '0;
      reset_clear_q <= 1'b0;
      halt_set_q    <= '0;
      restart_q     <= '0;
    end else begin
      irq_q         <= '0;
      reset_clear_q <= 1'b0;
      halt_set_q    <= '0;
      restart_q     <= '0;

      if (short_q != '0) begin
        short_q <= short_q - 1'b1;
      end
      if (timer_q != '0) begin
        timer_q <= timer_q - 1'b1;
      end

      // Requests that meet a running sequence
      if (commit_i && state_q != S_IDLE) begin
        if (state_q == S_BOOT) begin
          boot_commit_q <= 1'b1;
        end else begin
          busy_pend_q <= 1'b1;
        end
      end
      if (abort_i && (state_q inside {S_CLASSIFY, S_PWR_UP, S_PWR_WAIT, S_QUIESCE, S_DRAIN})) begin
        abort_pend_q <= 1'b1;
      end

      unique case (state_q)
        // --------------------------------------------------------------------
        // Reset configuration
        // --------------------------------------------------------------------
        S_BOOT: begin
          if (short_q == '0 && acked) begin
            state_q       <= (boot_commit_q || commit_i) ? S_CHECK : S_IDLE;
            boot_commit_q <= 1'b0;
          end
        end

        S_IDLE: begin
          if (commit_i) begin
            state_q <= S_CHECK;
          end
        end

        // --------------------------------------------------------------------
        // Validate and classify
        // --------------------------------------------------------------------
        S_CHECK: begin
          abort_pend_q <= 1'b0;
          if (check_done_i) begin
            if (check_ok_i) begin
              state_q <= S_CLASSIFY;
            end else begin
              outcome_q <= PRES_INVALID;
              state_q   <= S_RESULT;
            end
          end
        end

        S_CLASSIFY: begin
          for (int unsigned t = 0; t < N_TILES; t++) begin
            automatic pwr_state_e old_pwr = pwr_q[t];
            automatic pwr_state_e new_pwr = pwr_state_e'(shadow_pwr_i[t]);
            automatic logic       hit = class_affected[t];
            affected_q[t] <= hit;
            stop_q[t] <= hit && old_pwr == PWR_ON;
            wake_power_q[t] <= hit && old_pwr == PWR_POWER && new_pwr != PWR_POWER;
            wake_clock_q[t] <= hit && old_pwr == PWR_CLOCK && new_pwr == PWR_ON;
            reset_req_q[t] <= hit && shadow_reset_i[t];
            gate_clock_q[t] <= hit && new_pwr != PWR_ON
                               && (old_pwr == PWR_ON || (old_pwr == PWR_POWER && new_pwr == PWR_CLOCK));
            gate_power_q[t] <= hit && new_pwr == PWR_POWER && old_pwr != PWR_POWER;
            await_tile_q[t] <= hit && (new_pwr == PWR_ON || (old_pwr == PWR_POWER && new_pwr == PWR_CLOCK));
            release_q[t] <= hit && new_pwr == PWR_ON;
            new_owned_q[t] <= sh_owned[t];
            new_owner_q[t] <= sh_owner[t];
            bank_change_q[t] <= (sh_owned[t] != bank_owned_q[t])
                                || (sh_owned[t] && sh_owner[t] != bank_owner_q[t]);
          end
          new_member_q   <= sh_member;
          new_part_q     <= sh_part;
          dma_affected_q <= class_dma;
          state_q        <= S_PWR_UP;
        end

        // --------------------------------------------------------------------
        // Power-up before any quiesce
        // --------------------------------------------------------------------
        S_PWR_UP: begin
          if (wake_power_q == '0) begin
            state_q <= S_QUIESCE;
          end else begin
            req_q   <= req_q & ~wake_power_q;
            timer_q <= pwr_timeout_i;
            state_q <= S_PWR_WAIT;
          end
        end

        S_PWR_WAIT: begin
          if (powered_up) begin
            state_q <= S_QUIESCE;
          end else if (timer_out) begin
            req_q     <= req_q | wake_power_q;
            outcome_q <= PRES_PWR_TIMEOUT;
            state_q   <= S_RESULT;
          end
        end

        // --------------------------------------------------------------------
        // Quiesce and drain
        // --------------------------------------------------------------------
        S_QUIESCE: begin
          quiesce_q  <= quiesce_q | stop_q;
          draining_q <= draining_q | affected_q;
          dma_hold_q <= dma_hold_q | dma_affected_q;
          short_q    <= SHORT_W'(QUIESCE_RT);
          timer_q    <= drain_timeout_i;
          state_q    <= S_DRAIN;
        end

        S_DRAIN: begin
          if (abort_pend_q) begin
            outcome_q <= PRES_ABORTED;
            state_q   <= S_ABORT;
          end else if (drained) begin
            state_q <= S_SWITCH;
          end else if (timer_out) begin
            outcome_q <= PRES_DRAIN_TIMEOUT;
            state_q   <= S_ABORT;
          end
        end

        // Gated tiles keep quiesce; tiles powered up in step 3 go back down
        S_ABORT: begin
          for (int unsigned t = 0; t < N_TILES; t++) begin
            if (pwr_q[t] == PWR_ON && affected_q[t]) begin
              quiesce_q[t] <= 1'b0;
            end
          end
          draining_q <= '0;
          dma_hold_q <= '0;
          req_q      <= req_q | wake_power_q;
          state_q    <= S_RESULT;
        end

        // --------------------------------------------------------------------
        // Switch
        // --------------------------------------------------------------------
        S_SWITCH: begin
          epoch_q   <= next_epoch;
          members_q <= shadow_members_i;
          for (int unsigned p = 0; p < N_PART; p++) begin
            part_q[p]      <= shadow_part_i[p];
            part_q[p].part <= PART_W'(p);
          end
          for (int unsigned t = 0; t < N_TILES; t++) begin
            pwr_q[t]    <= pwr_state_e'(shadow_pwr_i[t]);
            action_q[t] <= shadow_action_i[t];
            if (bank_change_q[t]) begin
              bank_cfg_q[t].owned <= new_owned_q[t];
              bank_cfg_q[t].owner <= new_owner_q[t];
              bank_cfg_q[t].epoch <= next_epoch;
            end
            sync_valid_q[t] <= new_member_q[t] && shadow_pwr_i[t] == 2'(PWR_ON);
          end
          member_q     <= new_member_q;
          tile_part_q  <= new_part_q;
          bank_owned_q <= new_owned_q;
          bank_owner_q <= new_owner_q;
          rst_q        <= rst_q | reset_req_q | wake_power_q;
          clk_en_q     <= clk_en_q | wake_power_q | wake_clock_q;
          reset_cnt_q  <= ((reset_req_q | wake_power_q) != '0) ? SHORT_W'(RESET_CYCLES) : '0;
          deliver_q    <= '0;
          short_q      <= SHORT_W'(ACK_SETTLE);
          state_q      <= S_ACK;
        end

        // Configuration delivery, one partition per cycle, then the wait
        S_ACK: begin
          if (32'(deliver_q) < N_PART) begin
            deliver_q <= deliver_q + 1'b1;
            for (int unsigned t = 0; t < N_TILES; t++) begin
              if (await_tile_q[t] && new_part_q[t] == PART_W'(deliver_q)) begin
                tile_cfg_q[t].part <= part_q[deliver_q[PART_IDX_W-1:0]];
                tile_cfg_q[t].part.valid <= new_member_q[t] && part_q[deliver_q[PART_IDX_W-1:0]].valid;
                tile_cfg_q[t].epoch <= epoch_q;
              end
            end
          end

          // Isolation drops in the last reset cycle so the acknowledge can pass
          if (reset_cnt_q != '0) begin
            reset_cnt_q <= reset_cnt_q - 1'b1;
            if (reset_cnt_q == SHORT_W'(1)) begin
              iso_q <= iso_q & ~wake_power_q;
              rst_q <= rst_q & ~(reset_req_q | wake_power_q);
            end
          end
          if (32'(deliver_q) < N_PART || reset_cnt_q != '0) begin
            short_q <= SHORT_W'(ACK_SETTLE);
          end

          if (delivered && acked) begin
            state_q <= S_RELEASE;
          end
        end

        // --------------------------------------------------------------------
        // Release, then gate
        // --------------------------------------------------------------------
        S_RELEASE: begin
          quiesce_q  <= quiesce_q & ~release_q;
          draining_q <= '0;
          dma_hold_q <= '0;
          restart_q  <= reset_req_q | wake_power_q;
          halt_set_q <= release_q & action_q;
          outcome_q  <= PRES_OK;
          state_q    <= ((gate_clock_q | gate_power_q) != '0) ? S_GATE_CLK : S_RESULT;
        end

        S_GATE_CLK: begin
          clk_en_q <= clk_en_q & ~gate_clock_q;
          state_q  <= (gate_power_q != '0) ? S_GATE_ISO : S_RESULT;
        end

        S_GATE_ISO: begin
          iso_q   <= iso_q | gate_power_q;
          rst_q   <= rst_q | gate_power_q;
          state_q <= S_GATE_REQ;
        end

        S_GATE_REQ: begin
          req_q   <= req_q | gate_power_q;
          timer_q <= pwr_timeout_i;
          state_q <= S_GATE_WAIT;
        end

        S_GATE_WAIT: begin
          if (gated) begin
            state_q <= S_RESULT;
          end else if (timer_out) begin
            outcome_q <= PRES_GATE_TIMEOUT;
            state_q   <= S_RESULT;
          end
        end

        // --------------------------------------------------------------------
        // Result and interrupt
        // --------------------------------------------------------------------
        S_RESULT: begin
          result_q      <= outcome_q;
          irq_q         <= (outcome_q == PRES_OK) ? 2'b01 : 2'b10;
          reset_clear_q <= 1'b1;
          affected_q    <= '0;
          stop_q        <= '0;
          await_tile_q  <= '0;
          bank_change_q <= '0;
          abort_pend_q  <= 1'b0;
          state_q       <= (busy_pend_q || commit_i) ? S_BUSY_GAP : S_IDLE;
        end

        S_BUSY_GAP: begin
          state_q <= S_BUSY_REPORT;
        end

        S_BUSY_REPORT: begin
          result_q    <= PRES_BUSY;
          irq_q       <= 2'b10;
          busy_pend_q <= 1'b0;
          state_q     <= S_IDLE;
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign check_start_o = (state_q == S_IDLE && commit_i)
                         || (state_q == S_BOOT && short_q == '0 && acked
                             && (boot_commit_q || commit_i));
  assign busy_o = !(state_q inside {S_IDLE, S_BOOT}) || boot_commit_q;
  assign ack_wait_o = (state_q == S_BOOT) || (state_q == S_ACK && 32'(deliver_q) >= N_PART);
  assign result_o = result_q;
  assign reset_clear_o = reset_clear_q;
  assign halt_set_o = halt_set_q;
  assign restart_o = restart_q;

  assign active_part_o = part_q;
  assign active_members_o = members_q;
  assign active_pwr_o = pwr_q;
  assign active_action_o = action_q;
  assign epoch_o = epoch_q;

  assign tile_cfg_o = tile_cfg_q;
  assign quiesce_o = quiesce_q;
  assign clk_en_o = clk_en_q;
  assign iso_o = iso_q;
  assign tile_rst_o = rst_q;
  assign pwr_req_o = req_q;
  assign bank_cfg_o = bank_cfg_q;
  assign sync_valid_o = sync_valid_q;
  assign sync_part_o = tile_part_q;
  assign draining_o = draining_q;
  assign dma_hold_o = dma_hold_q;
  assign affected_o = affected_q;
  assign irq_o = irq_q;

endmodule
