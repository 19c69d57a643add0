// ============================================================================
// jv_ni.sv : Tile network interface
// ============================================================================

module jv_ni
  import jv_pkg::*;
  import jv_ni_pkg::*;
#(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NODE_W-1:0] node_i,

    jv_mem_if.ni icache,
    jv_mem_if.ni lsu,
    jv_mem_if.ni vlsu,

    jv_link_if.tx req_out,
    jv_link_if.rx rsp_in,

    jv_tile_ctrl_if.tile ctrl,
    jv_tcfg_if.ni        tcfg,

    input logic vec_idle_i
);

  // ==========================================================================
  // Requester ports as arrays
  // ==========================================================================
  // The 64-bit ports are widened to the 64-byte word by replication, which
  // puts every byte in its natural lane; the packetizer masks the rest.
  logic  [N_PORTS-1:0]                  req_valid;
  logic  [N_PORTS-1:0]                  req_ready;
  op_e   [N_PORTS-1:0]                  req_op;
  size_e [N_PORTS-1:0]                  req_size;
  logic  [N_PORTS-1:0][    PADDR_W-1:0] req_addr;
  logic  [N_PORTS-1:0][     LINE_W-1:0] req_wdata;
  logic  [N_PORTS-1:0][LINE_MASK_W-1:0] req_wmask;

  typedef struct packed {
    op_e                op;
    size_e              size;
    logic [PADDR_W-1:0] addr;
  } port_head_t;

  typedef struct packed {
    port_head_t      head;
    logic [XLEN-1:0] wdata;
  } scalar_req_t;

  typedef struct packed {
    port_head_t             head;
    logic [LINE_W-1:0]      wdata;
    logic [LINE_MASK_W-1:0] wmask;
  } vector_req_t;

  logic        [N_PORTS-1:0]              slice_valid;
  logic        [N_PORTS-1:0]              parked;
  logic        [N_PORTS-1:0]              park;
  logic        [N_PORTS-1:0]              tag_next;
  logic        [N_PORTS-1:0]              port_vc;
  logic        [N_PORTS-1:0]              behind;
  logic        [N_PORTS-1:0][N_PORTS-1:0] older_q;

  port_head_t                             icache_in;
  port_head_t                             icache_out;
  scalar_req_t                            lsu_in;
  scalar_req_t                            lsu_out;
  vector_req_t                            vlsu_in;
  vector_req_t                            vlsu_out;

  // Every requester port enters through a skid buffer
  assign icache_in = '{op: icache.req_op, size: icache.req_size, addr: icache.req_addr};

  jv_ni_slice #(
      .WIDTH($bits(port_head_t))
  ) u_slice_icache (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .allow_i    (tag_next[PORT_ICACHE]),
      .in_valid_i (icache.req_valid),
      .in_ready_o (icache.req_ready),
      .in_data_i  (icache_in),
      .out_valid_o(slice_valid[PORT_ICACHE]),
      .out_ready_i(req_ready[PORT_ICACHE]),
      .out_data_o (icache_out),
      .parked_o   (parked[PORT_ICACHE]),
      .park_o     (park[PORT_ICACHE])
  );

  assign lsu_in = '{
          head: '{op: lsu.req_op, size: lsu.req_size, addr: lsu.req_addr},
          wdata: lsu.req_wdata
      };

  jv_ni_slice #(
      .WIDTH($bits(scalar_req_t))
  ) u_slice_lsu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .allow_i    (tag_next[PORT_LSU]),
      .in_valid_i (lsu.req_valid),
      .in_ready_o (lsu.req_ready),
      .in_data_i  (lsu_in),
      .out_valid_o(slice_valid[PORT_LSU]),
      .out_ready_i(req_ready[PORT_LSU]),
      .out_data_o (lsu_out),
      .parked_o   (parked[PORT_LSU]),
      .park_o     (park[PORT_LSU])
  );

  assign vlsu_in = '{
          head: '{op: vlsu.req_op, size: vlsu.req_size, addr: vlsu.req_addr},
          wdata: vlsu.req_wdata,
          wmask: vlsu.req_wmask
      };

  jv_ni_slice #(
      .WIDTH($bits(vector_req_t))
  ) u_slice_vlsu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .allow_i    (tag_next[PORT_VLSU]),
      .in_valid_i (vlsu.req_valid),
      .in_ready_o (vlsu.req_ready),
      .in_data_i  (vlsu_in),
      .out_valid_o(slice_valid[PORT_VLSU]),
      .out_ready_i(req_ready[PORT_VLSU]),
      .out_data_o (vlsu_out),
      .parked_o   (parked[PORT_VLSU]),
      .park_o     (park[PORT_VLSU])
  );

  // Requests of one VC leave in the order the ports took them, and the two
  // VCs do not wait on each other. A parked request goes before every request
  // on its VC taken after it, and requests taken in the same cycle are ordered
  // by the arbiter. older_q[i][j] is set while the request parked at port i
  // came before the one parked at port j.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N_PORTS; i++) begin
        if (park[i]) begin
          for (int unsigned j = 0; j < N_PORTS; j++) begin
            older_q[j][i] <= parked[j];
            older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N_PORTS; i++) begin
      port_vc[i] = addr_vc(req_addr[i]);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N_PORTS; i++) begin
      behind[i] = 1'b0;
      for (int unsigned j = 0; j < N_PORTS; j++) begin
        if ((j != i) && parked[j] && (port_vc[j] == port_vc[i])
            && (!parked[i] || older_q[j][i])) begin
          behind[i] = 1'b1;
        end
      end
      req_valid[i] = slice_valid[i] && !behind[i];
    end
  end

  // The instruction cache only reads, and the window check refuses any other
  // operation from it, so its write data is not carried
  assign req_op[PORT_ICACHE]    = icache_out.op;
  assign req_size[PORT_ICACHE]  = icache_out.size;
  assign req_addr[PORT_ICACHE]  = icache_out.addr;
  assign req_wdata[PORT_ICACHE] = '0;
  assign req_wmask[PORT_ICACHE] = '1;

  assign req_op[PORT_LSU]       = lsu_out.head.op;
  assign req_size[PORT_LSU]     = lsu_out.head.size;
  assign req_addr[PORT_LSU]     = lsu_out.head.addr;
  assign req_wdata[PORT_LSU]    = {(LINE_W / XLEN) {lsu_out.wdata}};
  assign req_wmask[PORT_LSU]    = '1;

  assign req_op[PORT_VLSU]      = vlsu_out.head.op;
  assign req_size[PORT_VLSU]    = vlsu_out.head.size;
  assign req_addr[PORT_VLSU]    = vlsu_out.head.addr;
  assign req_wdata[PORT_VLSU]   = vlsu_out.wdata;
  assign req_wmask[PORT_VLSU]   = vlsu_out.wmask;

  // ==========================================================================
  // Configuration and control
  // ==========================================================================
  part_cfg_t cfg;
  epoch_t    epoch;
  logic      cfg_ready;
  logic      ni_idle;

  jv_ni_cfg u_cfg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ctrl       (ctrl),
      .tcfg       (tcfg),
      .vec_idle_i (vec_idle_i),
      .ni_idle_i  (ni_idle),
      .cfg_o      (cfg),
      .epoch_o    (epoch),
      .cfg_ready_o(cfg_ready)
  );

  // ==========================================================================
  // Request path
  // ==========================================================================
  logic [  N_PORTS-1:0]                tag_free;
  logic [  N_PORTS-1:0][MAX_IDX_W-1:0] tag_idx;
  logic [  N_PORTS-1:0]                alloc;
  logic                                alloc_multi;
  logic                                refuse;
  logic [   PORT_W-1:0]                refuse_port;
  logic [MAX_IDX_W-1:0]                refuse_idx;
  logic                                req_idle;

  jv_ni_req #(
      .MESH_COLS(MESH_COLS),
      .MESH_ROWS(MESH_ROWS)
  ) u_req (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .node_i       (node_i),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_op_i     (req_op),
      .req_size_i   (req_size),
      .req_addr_i   (req_addr),
      .req_wdata_i  (req_wdata),
      .req_wmask_i  (req_wmask),
      .tag_free_i   (tag_free),
      .tag_idx_i    (tag_idx),
      .alloc_o      (alloc),
      .alloc_multi_o(alloc_multi),
      .refuse_o     (refuse),
      .refuse_port_o(refuse_port),
      .refuse_idx_o (refuse_idx),
      .cfg_i        (cfg),
      .epoch_i      (epoch),
      .cfg_ready_i  (cfg_ready),
      .req_out      (req_out),
      .idle_o       (req_idle)
  );

  // ==========================================================================
  // Response path
  // ==========================================================================
  logic    [      N_PORTS-1:0][MAX_IDX_W-1:0] head_idx;
  logic    [      N_PORTS-1:0][          1:0] ret_beat;
  logic    [      N_PORTS-1:0]                bypass_open;
  logic    [      N_PORTS-1:0]                ram_free;
  logic    [      N_PORTS-1:0][VLSU_TAGS-1:0] multi;
  logic    [      N_PORTS-1:0]                rsp_bypass;
  logic    [      N_PORTS-1:0]                rsp_write;
  logic    [      N_PORTS-1:0]                rsp_fail;
  logic    [    MAX_IDX_W-1:0]                rsp_idx;
  logic    [              1:0]                rsp_beat;
  status_e                                    rsp_status;
  logic    [  FLIT_DATA_W-1:0]                rsp_data;
  logic    [2*FLIT_DATA_W-1:0]                rsp_pair_data;
  logic                                       rsp_idle;
  logic    [      N_PORTS-1:0]                rob_idle;

  jv_ni_rsp u_rsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rsp_in       (rsp_in),
      .head_idx_i   (head_idx),
      .ret_beat_i   (ret_beat),
      .bypass_open_i(bypass_open),
      .ram_free_i   (ram_free),
      .multi_i      (multi),
      .bypass_o     (rsp_bypass),
      .write_o      (rsp_write),
      .fail_o       (rsp_fail),
      .idx_o        (rsp_idx),
      .beat_o       (rsp_beat),
      .status_o     (rsp_status),
      .data_o       (rsp_data),
      .pair_data_o  (rsp_pair_data),
      .idle_o       (rsp_idle)
  );

  // ==========================================================================
  // Reorder buffers
  // ==========================================================================
  // The VLSU buffer holds 16 tags of two 256-bit words in the 64-word macro,
  // the smallest one the platform offers. The others stay in flops.
  logic [ICACHE_TAGS-1:0] icache_multi;
  logic [LSU_TAGS-1:0]    lsu_multi;

  jv_ni_rob #(
      .TAGS     (ICACHE_TAGS),
      .MULTI    (1'b1),
      .RAM_WORDS(2 * ICACHE_TAGS)
  ) u_rob_icache (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_ready_o     (tag_free[PORT_ICACHE]),
      .alloc_ready_next_o(tag_next[PORT_ICACHE]),
      .alloc_idx_o       (tag_idx[PORT_ICACHE]),
      .alloc_i           (alloc[PORT_ICACHE]),
      .alloc_multi_i     (alloc_multi),
      .local_fail_i      (refuse && (refuse_port == PORT_ICACHE)),
      .local_fail_idx_i  (refuse_idx),
      .net_fail_i        (rsp_fail[PORT_ICACHE]),
      .net_fail_idx_i    (rsp_idx),
      .net_fail_status_i (rsp_status),
      .head_idx_o        (head_idx[PORT_ICACHE]),
      .ret_beat_o        (ret_beat[PORT_ICACHE]),
      .bypass_open_o     (bypass_open[PORT_ICACHE]),
      .ram_free_o        (ram_free[PORT_ICACHE]),
      .multi_o           (icache_multi),
      .bypass_i          (rsp_bypass[PORT_ICACHE]),
      .bypass_data_i     (rsp_data),
      .write_i           (rsp_write[PORT_ICACHE]),
      .write_idx_i       (rsp_idx),
      .write_word_i      (rsp_beat[1]),
      .write_data_i      (rsp_pair_data),
      .rsp_valid_o       (icache.rsp_valid),
      .rsp_ready_i       (icache.rsp_ready),
      .rsp_status_o      (icache.rsp_status),
      .rsp_beat_o        (icache.rsp_beat),
      .rsp_last_o        (icache.rsp_last),
      .rsp_data_o        (icache.rsp_data),
      .idle_o            (rob_idle[PORT_ICACHE])
  );

  jv_ni_rob #(
      .TAGS     (LSU_TAGS),
      .MULTI    (1'b0),
      .RAM_WORDS(LSU_TAGS)
  ) u_rob_lsu (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_ready_o     (tag_free[PORT_LSU]),
      .alloc_ready_next_o(tag_next[PORT_LSU]),
      .alloc_idx_o       (tag_idx[PORT_LSU]),
      .alloc_i           (alloc[PORT_LSU]),
      .alloc_multi_i     (alloc_multi),
      .local_fail_i      (refuse && (refuse_port == PORT_LSU)),
      .local_fail_idx_i  (refuse_idx),
      .net_fail_i        (rsp_fail[PORT_LSU]),
      .net_fail_idx_i    (rsp_idx),
      .net_fail_status_i (rsp_status),
      .head_idx_o        (head_idx[PORT_LSU]),
      .ret_beat_o        (ret_beat[PORT_LSU]),
      .bypass_open_o     (bypass_open[PORT_LSU]),
      .ram_free_o        (ram_free[PORT_LSU]),
      .multi_o           (lsu_multi),
      .bypass_i          (rsp_bypass[PORT_LSU]),
      .bypass_data_i     (rsp_data),
      .write_i           (rsp_write[PORT_LSU]),
      .write_idx_i       (rsp_idx),
      .write_word_i      (rsp_beat[1]),
      .write_data_i      (rsp_data),
      .rsp_valid_o       (lsu.rsp_valid),
      .rsp_ready_i       (lsu.rsp_ready),
      .rsp_status_o      (lsu.rsp_status),
      .rsp_beat_o        (lsu.rsp_beat),
      .rsp_last_o        (lsu.rsp_last),
      .rsp_data_o        (lsu.rsp_data),
      .idle_o            (rob_idle[PORT_LSU])
  );

  jv_ni_rob #(
      .TAGS     (VLSU_TAGS),
      .MULTI    (1'b1),
      .RAM_WORDS(64)
  ) u_rob_vlsu (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_ready_o     (tag_free[PORT_VLSU]),
      .alloc_ready_next_o(tag_next[PORT_VLSU]),
      .alloc_idx_o       (tag_idx[PORT_VLSU]),
      .alloc_i           (alloc[PORT_VLSU]),
      .alloc_multi_i     (alloc_multi),
      .local_fail_i      (refuse && (refuse_port == PORT_VLSU)),
      .local_fail_idx_i  (refuse_idx),
      .net_fail_i        (rsp_fail[PORT_VLSU]),
      .net_fail_idx_i    (rsp_idx),
      .net_fail_status_i (rsp_status),
      .head_idx_o        (head_idx[PORT_VLSU]),
      .ret_beat_o        (ret_beat[PORT_VLSU]),
      .bypass_open_o     (bypass_open[PORT_VLSU]),
      .ram_free_o        (ram_free[PORT_VLSU]),
      .multi_o           (multi[PORT_VLSU]),
      .bypass_i          (rsp_bypass[PORT_VLSU]),
      .bypass_data_i     (rsp_data),
      .write_i           (rsp_write[PORT_VLSU]),
      .write_idx_i       (rsp_idx),
      .write_word_i      (rsp_beat[1]),
      .write_data_i      (rsp_pair_data),
      .rsp_valid_o       (vlsu.rsp_valid),
      .rsp_ready_i       (vlsu.rsp_ready),
      .rsp_status_o      (vlsu.rsp_status),
      .rsp_beat_o        (vlsu.rsp_beat),
      .rsp_last_o        (vlsu.rsp_last),
      .rsp_data_o        (vlsu.rsp_data),
      .idle_o            (rob_idle[PORT_VLSU])
  );

  assign multi[PORT_ICACHE] = VLSU_TAGS'(icache_multi);
  assign multi[PORT_LSU] = VLSU_TAGS'(lsu_multi);

  // ==========================================================================
  // Idle for the quiesced report
  // ==========================================================================
  assign ni_idle = ({vlsu.req_valid, lsu.req_valid, icache.req_valid} == '0) && (parked == '0)
                   && req_idle && rsp_idle && (rob_idle == '1);

  // The scalar ports carry no byte mask of their own: the bytes written
  // follow from address and size. Beat bit 0 is not needed to pick a word.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_port;
  assign unused_port = ^{icache.req_wdata, icache.req_wmask, lsu.req_wmask, rsp_beat[0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
