// ============================================================================
// jv_ni_rsp.sv : Response input buffers and reorder dispatch
// ============================================================================

module jv_ni_rsp
  import jv_pkg::*;
  import jv_ni_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Response network
    jv_link_if.rx rsp_in,

    // Reorder buffers
    input logic [N_PORTS-1:0][MAX_IDX_W-1:0] head_idx_i,
    input logic [N_PORTS-1:0][          1:0] ret_beat_i,
    input logic [N_PORTS-1:0]                bypass_open_i,
    input logic [N_PORTS-1:0]                ram_free_i,
    input logic [N_PORTS-1:0][VLSU_TAGS-1:0] multi_i,

    output logic    [      N_PORTS-1:0] bypass_o,
    output logic    [      N_PORTS-1:0] write_o,
    output logic    [      N_PORTS-1:0] fail_o,
    output logic    [    MAX_IDX_W-1:0] idx_o,
    output logic    [              1:0] beat_o,
    output status_e                     status_o,
    output logic    [  FLIT_DATA_W-1:0] data_o,
    output logic    [2*FLIT_DATA_W-1:0] pair_data_o,

    output logic idle_o
);

  localparam int unsigned FIFO_CNT_W = $clog2(VC_DEPTH + 1);

  // ==========================================================================
  // Input buffers, one per VC
  // ==========================================================================
  logic    [N_VC-1:0]                 fifo_push;
  logic    [N_VC-1:0]                 fifo_push_ready;
  logic    [N_VC-1:0]                 fifo_valid;
  logic    [N_VC-1:0]                 fifo_pop;
  rsp_pl_t [N_VC-1:0]                 fifo_flit;
  logic    [N_VC-1:0][FIFO_CNT_W-1:0] fifo_count;
  logic    [N_VC-1:0]                 credit_q;

  for (genvar v = 0; v < N_VC; v++) begin : g_vc
    logic [RSP_PL_W-1:0] pop_data;

    assign fifo_push[v] = rst_ni && rsp_in.valid && (rsp_in.vc == VC_W'(v));

    jv_fifo #(
        .WIDTH(RSP_PL_W),
        .DEPTH(VC_DEPTH)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(fifo_push[v]),
        .push_ready_o(fifo_push_ready[v]),
        .push_data_i (rsp_in.payload),
        .pop_valid_o (fifo_valid[v]),
        .pop_ready_i (fifo_pop[v]),
        .pop_data_o  (pop_data),
        .count_o     (fifo_count[v])
    );

    assign fifo_flit[v] = rsp_pl_t'(pop_data);
  end

  // Credit for every flit leaving a buffer
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= fifo_pop;
    end
  end

  assign rsp_in.credit = rst_ni ? credit_q : '0;

  // ==========================================================================
  // Dispatch decision per VC head
  // ==========================================================================
  // An even beat of a four-beat response that cannot bypass waits in a
  // staging register for its odd partner, so the RAM is written two beats at
  // a time. The partner is the next flit on the same VC, because a VC carries
  // one packet at a time.
  logic     [N_VC-1:0]                  stage_valid_q;
  logic     [N_VC-1:0][FLIT_DATA_W-1:0] stage_data_q;

  tag_map_t [N_VC-1:0]                  map;
  logic     [N_VC-1:0]                  status_ok;
  logic     [N_VC-1:0]                  multi;
  logic     [N_VC-1:0]                  take_bypass;
  logic     [N_VC-1:0]                  take_stage;
  logic     [N_VC-1:0]                  take_write;
  logic     [N_VC-1:0]                  can_take;

  always_comb begin
    for (int unsigned v = 0; v < N_VC; v++) begin
      map[v] = tag_decode(fifo_flit[v].tag);
      status_ok[v] = (fifo_flit[v].status == ST_OK);
      multi[v] = multi_i[map[v].port][map[v].idx];
      take_bypass[v] = map[v].valid && status_ok[v] && bypass_open_i[map[v].port]
                       && (map[v].idx == head_idx_i[map[v].port])
                       && (fifo_flit[v].beat == ret_beat_i[map[v].port]);
      take_stage[v]  = map[v].valid && status_ok[v] && !take_bypass[v] && multi[v] && !fifo_flit[v].beat[0];
      take_write[v] = map[v].valid && status_ok[v] && !take_bypass[v] && !take_stage[v];
      can_take[v]    = fifo_valid[v]
                       && (!map[v].valid || !status_ok[v] || take_bypass[v] || take_stage[v]
                           || (take_write[v] && ram_free_i[map[v].port]));
    end
  end

  // Alternate VC priority
  logic prio_q;
  logic sel;
  logic sel_valid;

  // The reset gates the choice so that a gate-level simulation sees the
  // FIFO pops low in reset even while the unreset FIFO storage is unknown.
  assign sel_valid = rst_ni && (can_take != '0);
  assign sel       = (can_take[1] && (prio_q || !can_take[0]));

  always_comb begin
    fifo_pop = '0;
    if (sel_valid) begin
      fifo_pop[sel] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prio_q <= 1'b0;
    end else if (sel_valid) begin
      prio_q <= !sel;
    end
  end

  // ==========================================================================
  // Outputs to the reorder buffers
  // ==========================================================================
  always_comb begin
    bypass_o = '0;
    write_o  = '0;
    fail_o   = '0;
    if (sel_valid && map[sel].valid) begin
      if (!status_ok[sel]) begin
        fail_o[map[sel].port] = 1'b1;
      end else if (take_bypass[sel]) begin
        bypass_o[map[sel].port] = 1'b1;
      end else if (take_write[sel]) begin
        write_o[map[sel].port] = 1'b1;
      end
    end
  end

  assign idx_o    = map[sel].idx;
  assign beat_o   = fifo_flit[sel].beat;
  assign status_o = fifo_flit[sel].status;
  assign data_o   = fifo_flit[sel].data;

  // Odd beats carry their staged partner in the low half
  always_comb begin
    if (fifo_flit[sel].beat[0] && stage_valid_q[sel]) begin
      pair_data_o = {fifo_flit[sel].data, stage_data_q[sel]};
    end else begin
      pair_data_o = {fifo_flit[sel].data, fifo_flit[sel].data};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else if (sel_valid) begin
      if (take_stage[sel]) begin
        stage_valid_q[sel] <= 1'b1;
      end else if (take_write[sel]) begin
        stage_valid_q[sel] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sel_valid && take_stage[sel]) begin
      stage_data_q[sel] <= fifo_flit[sel].data;
    end
  end

  assign idle_o = (fifo_valid == '0) && (stage_valid_q == '0);

  // Routing fields are not needed at the endpoint. Buffer overflow is a
  // protocol error that the bound checker reports.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_link;
  assign unused_link = ^{rsp_in.head, rsp_in.tail, rsp_in.dst, fifo_push_ready, fifo_count};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
