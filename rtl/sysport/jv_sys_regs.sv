// ============================================================================
// jv_sys_regs.sv : AXI4-Lite subordinate and host registers
// ============================================================================

module jv_sys_regs #(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite subordinate
    input  logic                         s_axil_awvalid,
    output logic                         s_axil_awready,
    input  logic [  jv_pkg::AXIL_AW-1:0] s_axil_awaddr,
    input  logic [                  2:0] s_axil_awprot,
    input  logic                         s_axil_wvalid,
    output logic                         s_axil_wready,
    input  logic [  jv_pkg::AXIL_DW-1:0] s_axil_wdata,
    input  logic [jv_pkg::AXIL_DW/8-1:0] s_axil_wstrb,
    output logic                         s_axil_bvalid,
    input  logic                         s_axil_bready,
    output logic [                  1:0] s_axil_bresp,
    input  logic                         s_axil_arvalid,
    output logic                         s_axil_arready,
    input  logic [  jv_pkg::AXIL_AW-1:0] s_axil_araddr,
    input  logic [                  2:0] s_axil_arprot,
    output logic                         s_axil_rvalid,
    input  logic                         s_axil_rready,
    output logic [  jv_pkg::AXIL_DW-1:0] s_axil_rdata,
    output logic [                  1:0] s_axil_rresp,

    // Tile control and partition registers
    jv_reg_if.manager part_reg,

    // Host mailbox registers of the sync unit
    jv_reg_if.manager mbox_reg,

    // DMA channel registers
    jv_reg_if.manager dma_reg,

    // Interrupts
    input  logic [1:0] part_irq_i,
    input  logic       mbox_irq_i,
    input  logic       dma_irq_i,
    output logic       irq_o
);

  import jv_pkg::*;

  // ==========================================================================
  // Register values
  // ==========================================================================
  localparam int unsigned N_DMA_CHANNELS = 4;
  localparam int unsigned N_IRQ = 4;
  localparam int unsigned N_PART = n_partitions(MESH_COLS * MESH_ROWS);

  localparam logic [REG_DW-1:0] CONFIG_VALUE = {
    16'd0, 4'(N_DMA_CHANNELS), 4'(N_PART), 4'(MESH_ROWS), 4'(MESH_COLS)
  };

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_EXEC,
    ST_PART_REQ,
    ST_PART_RSP,
    ST_RESP
  } state_e;

  typedef logic [REG_AW-3:0] word_addr_t;

  // ==========================================================================
  // Capture
  // ==========================================================================
  // One access at a time. A write whose address or data has been captured
  // is served before any read, and a read is accepted only while neither
  // write channel is valid, so a write and a read presented together are
  // served write first.
  state_e                state_q;
  logic                  aw_have_q;
  logic                  w_have_q;
  logic   [  REG_AW-1:0] aw_addr_q;
  logic   [  REG_DW-1:0] w_data_q;
  logic   [REG_DW/8-1:0] w_strb_q;
  logic                  acc_write_q;
  logic   [  REG_AW-1:0] acc_addr_q;
  logic   [  REG_DW-1:0] rdata_q;
  logic                  err_q;
  logic                  aw_take;
  logic                  w_take;
  logic                  ar_take;

  assign s_axil_awready = rst_ni && (state_q == ST_IDLE) && !aw_have_q;
  assign s_axil_wready = rst_ni && (state_q == ST_IDLE) && !w_have_q;
  assign s_axil_arready = rst_ni && (state_q == ST_IDLE) && !aw_have_q && !w_have_q
                          && !s_axil_awvalid && !s_axil_wvalid;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;

  // ==========================================================================
  // Decode
  // ==========================================================================
  word_addr_t              acc_word;
  logic                    hit_id;
  logic                    hit_config;
  logic                    hit_status;
  logic                    hit_enable;
  logic                    hit_part;
  logic                    hit_mbox;
  logic                    hit_dma;
  logic                    hit_local;
  logic       [REG_DW-1:0] local_rdata;

  assign acc_word   = acc_addr_q[REG_AW-1:2];
  assign hit_id     = (acc_word == REG_ID[REG_AW-1:2]);
  assign hit_config = (acc_word == REG_CONFIG[REG_AW-1:2]);
  assign hit_status = (acc_word == REG_IRQ_STATUS[REG_AW-1:2]);
  assign hit_enable = (acc_word == REG_IRQ_ENABLE[REG_AW-1:2]);
  assign hit_local  = hit_id || hit_config || hit_status || hit_enable;
  assign hit_part   = (acc_addr_q >= REG_TILE_BASE) && (acc_addr_q < REG_DMA_BASE);
  assign hit_mbox   = (acc_addr_q[REG_AW-1:12] == REG_MBOX_BASE[REG_AW-1:12]);
  assign hit_dma    = (acc_addr_q[REG_AW-1:12] == REG_DMA_BASE[REG_AW-1:12]);

  // ==========================================================================
  // Interrupt registers
  // ==========================================================================
  logic [N_IRQ-1:0] irq_status_q;
  logic [N_IRQ-1:0] irq_enable_q;
  logic             irq_q;
  logic             local_write;
  logic [N_IRQ-1:0] status_clear;
  logic [N_IRQ-1:0] irq_event;

  assign local_write  = (state_q == ST_EXEC) && acc_write_q;
  assign status_clear = (local_write && hit_status && w_strb_q[0]) ? w_data_q[N_IRQ-1:0] : '0;
  assign irq_event    = {mbox_irq_i, dma_irq_i, part_irq_i};

  always_comb begin
    local_rdata = '0;
    if (hit_id) begin
      local_rdata = JV_ID_VALUE;
    end
    if (hit_config) begin
      local_rdata = CONFIG_VALUE;
    end
    if (hit_status) begin
      local_rdata[N_IRQ-1:0] = irq_status_q;
    end
    if (hit_enable) begin
      local_rdata[N_IRQ-1:0] = irq_enable_q;
    end
  end

  // A new event wins over a clear in the same cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~status_clear) | irq_event;
      if (local_write && hit_enable && w_strb_q[0]) begin
        irq_enable_q <= w_data_q[N_IRQ-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = rst_ni && irq_q;

  // ==========================================================================
  // Access sequence
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      aw_have_q   <= 1'b0;
      w_have_q    <= 1'b0;
      acc_write_q <= 1'b0;
      err_q       <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_have_q <= 1'b1;
      end
      if (w_take) begin
        w_have_q <= 1'b1;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (aw_have_q && w_have_q) begin
            acc_write_q <= 1'b1;
            state_q     <= ST_EXEC;
          end else if (ar_take) begin
            acc_write_q <= 1'b0;
            state_q     <= ST_EXEC;
          end
        end
        ST_EXEC: begin
          if (hit_part || hit_mbox || hit_dma) begin
            state_q <= ST_PART_REQ;
          end else begin
            err_q   <= !hit_local;
            state_q <= ST_RESP;
          end
        end
        ST_PART_REQ: begin
          if (hit_dma ? dma_reg.req_ready : hit_mbox ? mbox_reg.req_ready : part_reg.req_ready) begin
            state_q <= ST_PART_RSP;
          end
        end
        ST_PART_RSP: begin
          if (hit_dma && dma_reg.rsp_valid) begin
            err_q   <= dma_reg.rsp_err;
            state_q <= ST_RESP;
          end else if (hit_mbox && mbox_reg.rsp_valid) begin
            err_q   <= mbox_reg.rsp_err;
            state_q <= ST_RESP;
          end else if (!hit_mbox && !hit_dma && part_reg.rsp_valid) begin
            err_q   <= part_reg.rsp_err;
            state_q <= ST_RESP;
          end
        end
        ST_RESP: begin
          if (acc_write_q ? s_axil_bready : s_axil_rready) begin
            aw_have_q <= 1'b0;
            w_have_q  <= 1'b0;
            state_q   <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_take) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (state_q == ST_IDLE) begin
      acc_addr_q <= (aw_have_q && w_have_q) ? aw_addr_q : s_axil_araddr;
    end
    if (state_q == ST_EXEC) begin
      rdata_q <= local_rdata;
    end
    if (state_q == ST_PART_RSP && !hit_mbox && !hit_dma && part_reg.rsp_valid) begin
      rdata_q <= part_reg.rsp_err ? '0 : part_reg.rsp_rdata;
    end
    if (state_q == ST_PART_RSP && hit_mbox && mbox_reg.rsp_valid) begin
      rdata_q <= mbox_reg.rsp_err ? '0 : mbox_reg.rsp_rdata;
    end
    if (state_q == ST_PART_RSP && hit_dma && dma_reg.rsp_valid) begin
      rdata_q <= dma_reg.rsp_err ? '0 : dma_reg.rsp_rdata;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign part_reg.req_valid = rst_ni && (state_q == ST_PART_REQ) && !hit_mbox && !hit_dma;
  assign part_reg.req_write = acc_write_q;
  assign part_reg.req_addr = acc_addr_q;
  assign part_reg.req_wdata = w_data_q;
  assign part_reg.req_wstrb = w_strb_q;

  assign mbox_reg.req_valid = rst_ni && (state_q == ST_PART_REQ) && hit_mbox;
  assign mbox_reg.req_write = acc_write_q;
  assign mbox_reg.req_addr = acc_addr_q;
  assign mbox_reg.req_wdata = w_data_q;
  assign mbox_reg.req_wstrb = w_strb_q;
  assign dma_reg.req_valid = rst_ni && (state_q == ST_PART_REQ) && hit_dma;
  assign dma_reg.req_write = acc_write_q;
  assign dma_reg.req_addr = acc_addr_q;
  assign dma_reg.req_wdata = w_data_q;
  assign dma_reg.req_wstrb = w_strb_q;

  assign s_axil_bvalid = rst_ni && (state_q == ST_RESP) && acc_write_q;
  assign s_axil_bresp = err_q ? AXI_SLVERR : AXI_OKAY;
  assign s_axil_rvalid = rst_ni && (state_q == ST_RESP) && !acc_write_q;
  assign s_axil_rdata = acc_write_q ? '0 : rdata_q;
  assign s_axil_rresp = err_q ? AXI_SLVERR : AXI_OKAY;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot, w_data_q[REG_DW-1:N_IRQ],
                         w_strb_q[REG_DW/8-1:1], acc_addr_q[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
