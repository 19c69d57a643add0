// ============================================================================
// jv_sync_chk.sv : Bound assertions for jv_sync
// ============================================================================

module jv_sync_chk
  import jv_pkg::*;
  import jv_sync_pkg::*;
#(
    parameter int unsigned N_TILES = 16,
    parameter int unsigned N_PART  = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Request link
    input logic            req_valid,
    input logic            req_vc,
    input logic            req_tail,
    input logic [N_VC-1:0] req_credit,

    // Requests entering execution
    input logic     tile_valid,
    input tile_op_t tile_op,
    input logic     host_take,

    // Pending table and answers
    input entry_t [N_TILES-1:0] entry,
    input logic   [N_TILES-1:0] sent,
    input logic                 rsp_valid,
    input dest_t                rsp_dst,

    // Barriers and mailboxes
    input logic [N_PART-1:0][    N_TILES-1:0]              members,
    input logic [N_PART-1:0][ N_BARRIERS-1:0]              bar_complete,
    input logic                                            arrive,
    input logic [PART_W-1:0]                               a_part,
    input logic [ IDX_W-1:0]                               a_index,
    input logic [N_PART-1:0][N_MAILBOXES-1:0][COUNT_W-1:0] count_q
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Request input never stalls
  // ==========================================================================
  // Every flit returns its credit in the next cycle, and every packet
  // reaches execution two cycles after its tail, with no ready to wait on.
  a_credit_back :
  assert property (req_valid |=> req_credit == (N_VC'(1) << $past(req_vc)))
  else $error("sync request flit without its credit in the next cycle");

  a_credit_idle :
  assert property (!req_valid |=> req_credit == '0)
  else $error("sync credit returned without a flit");

  a_packet_taken :
  assert property (req_valid && req_tail |-> ##2 tile_valid)
  else $error("sync request packet did not reach execution");

  a_host_yields :
  assert property (!(tile_valid && host_take))
  else $error("host access taken in a cycle with a tile request");

  // ==========================================================================
  // One pending entry per tile, one answer per request
  // ==========================================================================
  logic [N_TILES-1:0] outstanding_q;
  logic [N_TILES-1:0] new_op;

  always_comb begin
    new_op = '0;
    if (tile_valid) begin
      new_op[tile_op.tile] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= (outstanding_q | new_op) & ~sent;
    end
  end

  a_sent_onehot :
  assert property ($onehot0(sent))
  else $error("more than one sync answer in a cycle");

  a_rsp_to_tile :
  assert property (rsp_valid |-> rsp_dst.ep == EP_TILE)
  else $error("sync answer not addressed to a tile");

  for (genvar t = 0; t < N_TILES; t++) begin : g_tile
    a_one_outstanding :
    assert property (new_op[t] |-> !outstanding_q[t] && entry[t].ctl.state == E_IDLE)
    else $error("tile %0d sent a sync request with one outstanding", t);

    a_answer_has_request :
    assert property (sent[t] |-> outstanding_q[t] && !new_op[t])
    else $error("sync answer to tile %0d without a request", t);

    a_entry_tracks :
    assert property ((entry[t].ctl.state != E_IDLE) == outstanding_q[t])
    else $error("pending entry of tile %0d out of step with its requests", t);

    c_withdrawn :
    cover property (entry[t].ctl.state == E_PARKED ##1
                    entry[t].ctl.state == E_READY && entry[t].ctl.status == ST_RETRY);
  end

  // ==========================================================================
  // Round-robin turn of the response output
  // ==========================================================================
  // A ready answer lets at most N_TILES - 1 answers to other tiles go first,
  // whatever their partition or kind.
  localparam int unsigned TURN_W = $clog2(N_TILES + 1);

  logic [N_TILES-1:0][TURN_W-1:0] passed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned t = 0; t < N_TILES; t++) begin
        if (entry[t].ctl.state != E_READY || sent[t]) begin
          passed_q[t] <= '0;
        end else if (sent != '0 && passed_q[t] != TURN_W'(N_TILES)) begin
          passed_q[t] <= passed_q[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < N_TILES; t++) begin : g_turn
    a_answer_turn :
    assert property (passed_q[t] < TURN_W'(N_TILES))
    else $error("answer to tile %0d waits behind %0d others", t, passed_q[t]);
  end

  // ==========================================================================
  // Barrier completion
  // ==========================================================================
  // Every member must be parked on the barrier or arriving now, judged from
  // the pending table rather than the arrival masks.
  logic [N_PART-1:0][N_BARRIERS-1:0][N_TILES-1:0] missing;

  always_comb begin
    for (int unsigned p = 0; p < N_PART; p++) begin
      for (int unsigned b = 0; b < N_BARRIERS; b++) begin
        for (int unsigned t = 0; t < N_TILES; t++) begin
          logic parked_here;
          logic arriving_here;
          parked_here = entry[t].ctl.state == E_PARKED && entry[t].ctl.kind == K_BARRIER
                        && entry[t].ctl.part == PART_W'(p) && entry[t].ctl.index == IDX_W'(b);
          arriving_here = arrive && tile_op.tile == NODE_W'(t) && a_part == PART_W'(p)
                          && a_index == IDX_W'(b);
          missing[p][b][t] = members[p][t] && !parked_here && !arriving_here;
        end
      end
    end
  end

  for (genvar p = 0; p < N_PART; p++) begin : g_part
    for (genvar b = 0; b < N_BARRIERS; b++) begin : g_barrier
      a_no_missing :
      assert property (bar_complete[p][b] |-> missing[p][b] == '0)
      else $error("barrier %0d of partition %0d completed without %h", b, p, missing[p][b]);

      c_complete :
      cover property (bar_complete[p][b]);
    end

    for (genvar m = 0; m < N_MAILBOXES; m++) begin : g_mbox
      a_count_bound :
      assert property (count_q[p][m] <= COUNT_W'(MBOX_DEPTH))
      else $error("mailbox %0d of partition %0d holds %0d words", m, p, count_q[p][m]);
    end
  end

  // ==========================================================================
  // Coverage
  // ==========================================================================
  logic [N_TILES-1:0] refill_now;

  always_comb begin
    for (int unsigned t = 0; t < N_TILES; t++) begin
      refill_now[t] = (entry[t].ctl.state == E_REFILL);
    end
  end

  c_refill :
  cover property (refill_now != '0);
  c_host_take :
  cover property (host_take);

endmodule

bind jv_sync jv_sync_chk #(
    .N_TILES(N_TILES),
    .N_PART (N_PART)
) u_sync_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid   (req_in.valid),
    .req_vc      (req_in.vc),
    .req_tail    (req_in.tail),
    .req_credit  (req_in.credit),
    .tile_valid  (tile_valid),
    .tile_op     (tile_op),
    .host_take   (host_take),
    .entry       (entry),
    .sent        (sent),
    .rsp_valid   (rsp_out.valid),
    .rsp_dst     (rsp_out.dst),
    .members     (u_exec.members),
    .bar_complete(u_exec.bar_complete),
    .arrive      (u_exec.arrive),
    .a_part      (u_exec.a_part),
    .a_index     (u_exec.a_index),
    .count_q     (u_exec.count_q)
);
