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

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_EXEC,
    ST_FWD_REQ,
    ST_FWD_RSP
  } state_e;

  typedef logic [REG_AW-3:0] word_addr_t;

  // ==========================================================================
  // Channel capture
  // ==========================================================================
  // Each of AW, W and AR has its own holding register, and its ready depends
  // only on that register, so the three can be taken in one cycle.
  logic                aw_have_q;
  logic                w_have_q;
  logic                ar_have_q;
  logic [  REG_AW-1:0] aw_addr_q;
  logic [  REG_DW-1:0] w_data_q;
  logic [REG_DW/8-1:0] w_strb_q;
  logic [  REG_AW-1:0] ar_addr_q;
  logic                aw_take;
  logic                w_take;
  logic                ar_take;

  assign s_axil_awready = rst_ni && !aw_have_q;
  assign s_axil_wready = rst_ni && !w_have_q;
  assign s_axil_arready = rst_ni && !ar_have_q;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;

  // ==========================================================================
  // Access choice
  // ==========================================================================
  // One access executes at a time. A write is ready once AW and W are both
  // held and its B register is free, a read once AR is held and its R
  // register is free. When both are ready they take turns, so a stream on
  // one channel never holds the other off.
  state_e state_q;
  logic   acc_write_q;
  logic   last_write_q;
  logic   write_ready;
  logic   read_ready;
  logic   start_write;
  logic   start_read;
  logic   acc_done;
  logic   b_valid_q;
  logic   r_valid_q;

  assign write_ready = aw_have_q && w_have_q && !b_valid_q;
  assign read_ready  = ar_have_q && !r_valid_q;
  assign start_write = (state_q == ST_IDLE) && write_ready && (!read_ready || !last_write_q);
  assign start_read  = (state_q == ST_IDLE) && read_ready && !start_write;

  // ==========================================================================
  // Decode
  // ==========================================================================
  logic       [  REG_AW-1:0] acc_addr_q;
  logic       [  REG_DW-1:0] acc_wdata_q;
  logic       [REG_DW/8-1:0] acc_wstrb_q;
  word_addr_t                acc_word;
  logic                      hit_id;
  logic                      hit_config;
  logic                      hit_status;
  logic                      hit_enable;
  logic                      hit_part;
  logic                      hit_mbox;
  logic                      hit_dma;
  logic                      hit_local;
  logic       [  REG_DW-1:0] local_rdata;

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

  assign local_write = (state_q == ST_EXEC) && acc_write_q;
  assign status_clear = (local_write && hit_status && acc_wstrb_q[0]) ? acc_wdata_q[N_IRQ-1:0] : '0;
  assign irq_event = {mbox_irq_i, dma_irq_i, part_irq_i};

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
      if (local_write && hit_enable && acc_wstrb_q[0]) begin
        irq_enable_q <= acc_wdata_q[N_IRQ-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = rst_ni && irq_q;

  // ==========================================================================
  // Access sequence
  // ==========================================================================
  logic fwd_req_ready;
  logic fwd_rsp_valid;
  logic fwd_rsp_err;
  logic [REG_DW-1:0] fwd_rsp_rdata;

  assign fwd_req_ready = hit_dma ? dma_reg.req_ready : hit_mbox ? mbox_reg.req_ready
                       : part_reg.req_ready;
  assign fwd_rsp_valid = hit_dma ? dma_reg.rsp_valid : hit_mbox ? mbox_reg.rsp_valid
                       : part_reg.rsp_valid;
  assign fwd_rsp_err = hit_dma ? dma_reg.rsp_err : hit_mbox ? mbox_reg.rsp_err : part_reg.rsp_err;
  assign fwd_rsp_rdata = hit_dma ? dma_reg.rsp_rdata : hit_mbox ? mbox_reg.rsp_rdata
                       : part_reg.rsp_rdata;

  assign acc_done = ((state_q == ST_EXEC) && !(hit_part || hit_mbox || hit_dma))
                    || ((state_q == ST_FWD_RSP) && fwd_rsp_valid);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      aw_have_q    <= 1'b0;
      w_have_q     <= 1'b0;
      ar_have_q    <= 1'b0;
      acc_write_q  <= 1'b0;
      last_write_q <= 1'b0;
    end else begin
      if (aw_take || start_write) begin
        aw_have_q <= aw_take;
      end
      if (w_take || start_write) begin
        w_have_q <= w_take;
      end
      if (ar_take || start_read) begin
        ar_have_q <= ar_take;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (start_write || start_read) begin
            acc_write_q  <= start_write;
            last_write_q <= start_write;
            state_q      <= ST_EXEC;
          end
        end
        ST_EXEC: begin
          state_q <= (hit_part || hit_mbox || hit_dma) ? ST_FWD_REQ : ST_IDLE;
        end
        ST_FWD_REQ: begin
          if (fwd_req_ready) begin
            state_q <= ST_FWD_RSP;
          end
        end
        ST_FWD_RSP: begin
          if (fwd_rsp_valid) begin
            state_q <= ST_IDLE;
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
    if (ar_take) begin
      ar_addr_q <= s_axil_araddr;
    end
    if (start_write || start_read) begin
      acc_addr_q <= start_write ? aw_addr_q : ar_addr_q;
    end
    if (start_write) begin
      acc_wdata_q <= w_data_q;
      acc_wstrb_q <= w_strb_q;
    end
  end

  // ==========================================================================
  // Response registers
  // ==========================================================================
  logic              acc_err;
  logic [REG_DW-1:0] acc_rdata;
  logic [       1:0] b_resp_q;
  logic [       1:0] r_resp_q;
  logic [REG_DW-1:0] r_data_q;

  assign acc_err   = (state_q == ST_EXEC) ? !hit_local : fwd_rsp_err;
  assign acc_rdata = (state_q == ST_EXEC) ? local_rdata : fwd_rsp_err ? '0 : fwd_rsp_rdata;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      if (acc_done && acc_write_q) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
      if (acc_done && !acc_write_q) begin
        r_valid_q <= 1'b1;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_done && acc_write_q) begin
      b_resp_q <= acc_err ? AXI_SLVERR : AXI_OKAY;
    end
    if (acc_done && !acc_write_q) begin
      r_resp_q <= acc_err ? AXI_SLVERR : AXI_OKAY;
      r_data_q <= acc_err ? '0 : acc_rdata;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  logic fwd_req;

  assign fwd_req = rst_ni && (state_q == ST_FWD_REQ);

  assign part_reg.req_valid = fwd_req && !hit_mbox && !hit_dma;
  assign part_reg.req_write = acc_write_q;
  assign part_reg.req_addr = acc_addr_q;
  assign part_reg.req_wdata = acc_wdata_q;
  assign part_reg.req_wstrb = acc_wstrb_q;

  assign mbox_reg.req_valid = fwd_req && hit_mbox;
  assign mbox_reg.req_write = acc_write_q;
  assign mbox_reg.req_addr = acc_addr_q;
  assign mbox_reg.req_wdata = acc_wdata_q;
  assign mbox_reg.req_wstrb = acc_wstrb_q;

  assign dma_reg.req_valid = fwd_req && hit_dma;
  assign dma_reg.req_write = acc_write_q;
  assign dma_reg.req_addr = acc_addr_q;
  assign dma_reg.req_wdata = acc_wdata_q;
  assign dma_reg.req_wstrb = acc_wstrb_q;

  assign s_axil_bvalid = rst_ni && b_valid_q;
  assign s_axil_bresp = b_resp_q;
  assign s_axil_rvalid = rst_ni && r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = r_resp_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot, acc_wdata_q[REG_DW-1:N_IRQ],
                         acc_wstrb_q[REG_DW/8-1:1], acc_addr_q[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
