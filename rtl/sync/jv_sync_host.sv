// ============================================================================
// jv_sync_host.sv : Host mailbox registers and doorbells
// ============================================================================

module jv_sync_host
  import jv_pkg::*;
  import jv_sync_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned N_PART  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    jv_reg_if.sub reg_bus,

    // Mailbox accesses executed by the sync pipeline
    output logic                  op_valid_o,
    input  logic                  op_take_i,
    output host_op_t              op_o,
    input  logic                  done_i,
    input  logic                  err_i,
    input  logic     [WORD_W-1:0] data_i,

    // Doorbells
    input  logic [N_TILES-1:0] bell_clear_i,
    input  logic [N_TILES-1:0] ring_i,
    output logic [N_TILES-1:0] tile_bell_o,
    output logic               ring_irq_o
);

  localparam int unsigned N_HOST_MBOX = N_PART * N_MAILBOXES;

  typedef enum logic [1:0] {
    H_IDLE,
    H_ISSUE,
    H_WAIT,
    H_RESP
  } host_state_e;

  // ==========================================================================
  // Decode
  // ==========================================================================
  logic [           11:0] offset;
  logic                   in_range;
  logic                   hit_mbox;
  logic [HOST_MBOX_W-1:0] mbox_sel;
  logic                   mbox_exists;
  logic [     REG_DW-1:0] strobe_bits;

  assign in_range    = (reg_bus.req_addr[REG_AW-1:12] == REG_MBOX_BASE[REG_AW-1:12]);
  assign offset      = {reg_bus.req_addr[11:2], 2'b00};
  assign hit_mbox    = (offset[11:8] == HREG_MBOX[11:8]);
  assign mbox_sel    = offset[3+:HOST_MBOX_W];
  assign mbox_exists = (32'(offset[7:3]) < N_HOST_MBOX);

  always_comb begin
    for (int unsigned b = 0; b < REG_DW / 8; b++) begin
      strobe_bits[8*b+:8] = {8{reg_bus.req_wstrb[b]}};
    end
  end

  // ==========================================================================
  // Access sequence
  // ==========================================================================
  host_state_e               state_q;
  host_op_t                  op_q;
  logic                      op_write_q;
  logic        [ REG_DW-1:0] rdata_q;
  logic                      err_q;
  logic        [ REG_DW-1:0] tx_hi_q;
  logic        [ REG_DW-1:0] rx_hi_q;
  logic        [N_TILES-1:0] tile_bell_q;
  logic        [N_TILES-1:0] host_bell_q;
  logic                      accept;
  logic        [N_TILES-1:0] bell_set;
  logic        [N_TILES-1:0] bell_ack;
  logic        [ REG_DW-1:0] local_rdata;
  logic                      local_err;

  assign accept = reg_bus.req_valid && reg_bus.req_ready;

  always_comb begin
    local_rdata = '0;
    local_err   = 1'b0;
    bell_set    = '0;
    bell_ack    = '0;
    unique case (offset)
      HREG_TX_HI: local_rdata = tx_hi_q;
      HREG_RX_HI: local_rdata = rx_hi_q;
      HREG_TILE_BELL: begin
        local_rdata = REG_DW'(tile_bell_q);
        if (reg_bus.req_write) begin
          bell_set = N_TILES'(reg_bus.req_wdata & strobe_bits);
        end
      end
      HREG_HOST_BELL: begin
        local_rdata = REG_DW'(host_bell_q);
        if (reg_bus.req_write) begin
          bell_ack = N_TILES'(reg_bus.req_wdata & strobe_bits);
        end
      end
      default: local_err = 1'b1;
    endcase
    if (!accept || !in_range || hit_mbox) begin
      bell_set = '0;
      bell_ack = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= H_IDLE;
      err_q   <= 1'b0;
      tx_hi_q <= '0;
      rx_hi_q <= '0;
    end else begin
      unique case (state_q)
        H_IDLE: begin
          if (accept) begin
            if (in_range && hit_mbox && mbox_exists) begin
              if (reg_bus.req_write && offset[2]) begin
                err_q   <= 1'b0;
                state_q <= H_RESP;
              end else begin
                state_q <= H_ISSUE;
              end
            end else begin
              err_q   <= !in_range || hit_mbox || local_err;
              state_q <= H_RESP;
              if (in_range && reg_bus.req_write && offset == HREG_TX_HI) begin
                tx_hi_q <= (tx_hi_q & ~strobe_bits) | (reg_bus.req_wdata & strobe_bits);
              end
            end
          end
        end
        H_ISSUE: begin
          if (op_take_i) begin
            state_q <= H_WAIT;
          end
        end
        H_WAIT: begin
          if (done_i) begin
            err_q   <= err_i;
            state_q <= H_RESP;
            if (!err_i && op_q.kind == K_RECV) begin
              rx_hi_q <= data_i[63:32];
            end
          end
        end
        H_RESP:  state_q <= H_IDLE;
        default: state_q <= H_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      op_write_q <= reg_bus.req_write;
      op_q.part  <= mbox_sel[IDX_W+:PART_W];
      op_q.index <= mbox_sel[IDX_W-1:0];
      op_q.data  <= {tx_hi_q, reg_bus.req_wdata & strobe_bits};
      rdata_q    <= reg_bus.req_write ? '0 : local_rdata;
      if (offset[2]) begin
        op_q.kind <= K_STATUS;
      end else begin
        op_q.kind <= reg_bus.req_write ? K_SEND : K_RECV;
      end
    end
    if (state_q == H_WAIT && done_i) begin
      rdata_q <= (err_i || op_write_q) ? '0 : data_i[31:0];
    end
  end

  assign reg_bus.req_ready = rst_ni && (state_q == H_IDLE);
  assign reg_bus.rsp_valid = rst_ni && (state_q == H_RESP);
  assign reg_bus.rsp_rdata = rdata_q;
  assign reg_bus.rsp_err   = err_q;

  assign op_valid_o        = (state_q == H_ISSUE);
  assign op_o              = op_q;

  // ==========================================================================
  // Doorbells
  // ==========================================================================
  // A set or a ring wins over a clear in the same cycle
  logic ring_irq_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tile_bell_q <= '0;
      host_bell_q <= '0;
      ring_irq_q  <= 1'b0;
    end else begin
      tile_bell_q <= (tile_bell_q & ~bell_clear_i) | bell_set;
      host_bell_q <= (host_bell_q & ~bell_ack) | ring_i;
      ring_irq_q  <= |ring_i;
    end
  end

  assign tile_bell_o = tile_bell_q;
  assign ring_irq_o  = ring_irq_q;

endmodule
