// ============================================================================
// jv_ni_cfg.sv : Tile configuration, invalidate and quiesce handshakes
// ============================================================================

module jv_ni_cfg
  import jv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    jv_tile_ctrl_if.tile ctrl,
    jv_tcfg_if.ni        tcfg,

    input logic vec_idle_i,
    // Nothing pending at the requester ports and every NI buffer empty
    input logic ni_idle_i,

    output part_cfg_t cfg_o,
    output epoch_t    epoch_o,
    // A configuration has been applied since reset
    output logic      cfg_ready_o
);

  typedef enum logic [1:0] {
    CFG_IDLE    = 2'd0,
    CFG_INVAL   = 2'd1,
    CFG_RELEASE = 2'd2
  } cfg_state_e;

  // ==========================================================================
  // Input registers
  // ==========================================================================
  tile_cfg_t            cfg_in_q;
  logic                 stop_q;
  logic                 start_q;
  logic      [XLEN-1:0] start_pc_q;
  logic                 core_stopped_q;
  logic                 vec_idle_q;
  logic                 sampled_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sampled_q      <= 1'b0;
      cfg_in_q       <= '0;
      stop_q         <= 1'b1;
      start_q        <= 1'b0;
      start_pc_q     <= '0;
      core_stopped_q <= 1'b0;
      vec_idle_q     <= 1'b0;
    end else begin
      sampled_q      <= 1'b1;
      cfg_in_q       <= ctrl.cfg;
      stop_q         <= ctrl.quiesce || ctrl.halt;
      start_q        <= ctrl.start;
      start_pc_q     <= ctrl.start_pc;
      core_stopped_q <= tcfg.stopped;
      vec_idle_q     <= vec_idle_i;
    end
  end

  // ==========================================================================
  // Apply sequence
  // ==========================================================================
  // The first configuration after reset is taken without an invalidate,
  // because the instruction cache left reset together with the NI.
  cfg_state_e state_q;
  logic       applied_q;
  part_cfg_t  cfg_q;
  epoch_t     epoch_q;
  tile_cfg_t  target_q;
  logic       inval_req_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= CFG_IDLE;
      applied_q   <= 1'b0;
      cfg_q       <= '0;
      epoch_q     <= '0;
      target_q    <= '0;
      inval_req_q <= 1'b0;
    end else begin
      case (state_q)
        CFG_IDLE: begin
          if (!applied_q && sampled_q) begin
            applied_q <= 1'b1;
            cfg_q     <= cfg_in_q.part;
            epoch_q   <= cfg_in_q.epoch;
          end else if (applied_q && cfg_in_q.epoch != epoch_q) begin
            if (cfg_in_q.part != cfg_q) begin
              target_q    <= cfg_in_q;
              inval_req_q <= 1'b1;
              state_q     <= CFG_INVAL;
            end else begin
              epoch_q <= cfg_in_q.epoch;
            end
          end
        end
        CFG_INVAL: begin
          if (tcfg.inval_ack) begin
            inval_req_q <= 1'b0;
            state_q     <= CFG_RELEASE;
          end
        end
        CFG_RELEASE: begin
          if (!tcfg.inval_ack) begin
            cfg_q   <= target_q.part;
            epoch_q <= target_q.epoch;
            state_q <= CFG_IDLE;
          end
        end
        default: state_q <= CFG_IDLE;
      endcase
    end
  end

  assign cfg_o       = cfg_q;
  assign epoch_o     = epoch_q;
  assign cfg_ready_o = applied_q;

  // ==========================================================================
  // Output registers
  // ==========================================================================
  // Quiesced is a state, not an answer to quiesce: a halted idle tile reports
  // it too. The controller raises quiesce before it drops halt, so the core
  // cannot restart between the two.
  epoch_t ack_epoch_q;
  logic   quiesced_q;
  logic   stopped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_epoch_q <= '0;
      quiesced_q  <= 1'b0;
      stopped_q   <= 1'b0;
    end else begin
      ack_epoch_q <= epoch_q;
      quiesced_q  <= core_stopped_q && vec_idle_q && ni_idle_i;
      stopped_q   <= core_stopped_q;
    end
  end

  assign ctrl.ack_epoch = ack_epoch_q;
  assign ctrl.quiesced  = quiesced_q;
  assign ctrl.stopped   = stopped_q;

  assign tcfg.cfg       = cfg_q;
  assign tcfg.stop      = stop_q;
  assign tcfg.start     = start_q;
  assign tcfg.start_pc  = start_pc_q;
  assign tcfg.inval_req = inval_req_q;

endmodule
