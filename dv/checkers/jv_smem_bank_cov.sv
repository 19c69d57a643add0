// ============================================================================
// jv_smem_bank_cov.sv : Bank cover points seen at the links
// ============================================================================

module jv_smem_bank_cov
  import jv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Request link
    input logic               req_valid,
    input logic               req_head,
    input req_pl_t            req_payload,
    input logic    [N_VC-1:0] req_credit,

    // Response link
    input logic    rsp_valid,
    input logic    rsp_tail,
    input rsp_pl_t rsp_payload,

    // Applied configuration
    input epoch_t ack_epoch
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned HELD_W = 6;

  typedef enum logic [2:0] {
    RESV_NONE,
    RESV_SET,
    RESV_OWN_WRITE,
    RESV_WRITE,
    RESV_AMO,
    RESV_OWNER
  } resv_e;

  typedef struct packed {
    logic [BANK_ROW_W-1:0] row;
    logic                  rmw;
    logic                  sc;
    logic [3:0]            offset;
    resv_e                 cause;
  } held_t;

  req_head_t                  head;
  logic                       head_in;
  logic                       rsp_done;
  logic      [BANK_ROW_W-1:0] row;
  logic      [           7:0] kind;

  assign head     = req_head_t'(req_payload.data);
  assign head_in  = req_valid && req_head;
  assign rsp_done = rsp_valid && rsp_tail;
  assign row      = head.addr[BANK_ADDR_W-1:WORD_OFS_W];
  assign kind     = {head.op, head.size};

  // ==========================================================================
  // Request kinds
  // ==========================================================================
  c_kind_read_1 :
  cover property (head_in && kind == {OP_READ, SZ_1});
  c_kind_read_2 :
  cover property (head_in && kind == {OP_READ, SZ_2});
  c_kind_read_4 :
  cover property (head_in && kind == {OP_READ, SZ_4});
  c_kind_read_8 :
  cover property (head_in && kind == {OP_READ, SZ_8});
  c_kind_read_16 :
  cover property (head_in && kind == {OP_READ, SZ_16});
  c_kind_read_32 :
  cover property (head_in && kind == {OP_READ, SZ_32});
  c_kind_read_64 :
  cover property (head_in && kind == {OP_READ, SZ_64});
  c_kind_write_1 :
  cover property (head_in && kind == {OP_WRITE, SZ_1});
  c_kind_write_2 :
  cover property (head_in && kind == {OP_WRITE, SZ_2});
  c_kind_write_4 :
  cover property (head_in && kind == {OP_WRITE, SZ_4});
  c_kind_write_8 :
  cover property (head_in && kind == {OP_WRITE, SZ_8});
  c_kind_write_16 :
  cover property (head_in && kind == {OP_WRITE, SZ_16});
  c_kind_write_32 :
  cover property (head_in && kind == {OP_WRITE, SZ_32});
  c_kind_write_64 :
  cover property (head_in && kind == {OP_WRITE, SZ_64});
  c_kind_lr_4 :
  cover property (head_in && kind == {OP_LR, SZ_4});
  c_kind_lr_8 :
  cover property (head_in && kind == {OP_LR, SZ_8});
  c_kind_sc_4 :
  cover property (head_in && kind == {OP_SC, SZ_4});
  c_kind_sc_8 :
  cover property (head_in && kind == {OP_SC, SZ_8});
  c_kind_amoswap_4 :
  cover property (head_in && kind == {OP_AMOSWAP, SZ_4});
  c_kind_amoswap_8 :
  cover property (head_in && kind == {OP_AMOSWAP, SZ_8});
  c_kind_amoadd_4 :
  cover property (head_in && kind == {OP_AMOADD, SZ_4});
  c_kind_amoadd_8 :
  cover property (head_in && kind == {OP_AMOADD, SZ_8});
  c_kind_amoxor_4 :
  cover property (head_in && kind == {OP_AMOXOR, SZ_4});
  c_kind_amoxor_8 :
  cover property (head_in && kind == {OP_AMOXOR, SZ_8});
  c_kind_amoand_4 :
  cover property (head_in && kind == {OP_AMOAND, SZ_4});
  c_kind_amoand_8 :
  cover property (head_in && kind == {OP_AMOAND, SZ_8});
  c_kind_amoor_4 :
  cover property (head_in && kind == {OP_AMOOR, SZ_4});
  c_kind_amoor_8 :
  cover property (head_in && kind == {OP_AMOOR, SZ_8});
  c_kind_amomin_4 :
  cover property (head_in && kind == {OP_AMOMIN, SZ_4});
  c_kind_amomin_8 :
  cover property (head_in && kind == {OP_AMOMIN, SZ_8});
  c_kind_amomax_4 :
  cover property (head_in && kind == {OP_AMOMAX, SZ_4});
  c_kind_amomax_8 :
  cover property (head_in && kind == {OP_AMOMAX, SZ_8});
  c_kind_amominu_4 :
  cover property (head_in && kind == {OP_AMOMINU, SZ_4});
  c_kind_amominu_8 :
  cover property (head_in && kind == {OP_AMOMINU, SZ_8});
  c_kind_amomaxu_4 :
  cover property (head_in && kind == {OP_AMOMAXU, SZ_4});
  c_kind_amomaxu_8 :
  cover property (head_in && kind == {OP_AMOMAXU, SZ_8});

  // ==========================================================================
  // Queue occupancy
  // ==========================================================================
  // Requests held are those arrived and not yet answered, which counts the
  // input queue together with the requests in the pipeline and response
  // queue. Full is every link credit held by the bank.
  logic [HELD_W-1:0] held_count_q;
  logic [       2:0] flits_held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_count_q <= '0;
      flits_held_q <= '0;
    end else begin
      held_count_q <= held_count_q + HELD_W'(head_in) - HELD_W'(rsp_done);
      flits_held_q <= flits_held_q + 3'(req_valid) - 3'(req_credit[0]);
    end
  end

  c_queue_0 :
  cover property (head_in && held_count_q == '0);
  c_queue_1_7 :
  cover property (held_count_q inside {[1 : 7]});
  c_queue_8_15 :
  cover property (held_count_q inside {[8 : 15]});
  c_queue_16 :
  cover property (held_count_q >= HELD_W'(16));
  c_queue_full :
  cover property (flits_held_q == 3'(VC_DEPTH));

  // ==========================================================================
  // Reservations and read-modify-write hazards
  // ==========================================================================
  // Requests are answered in arrival order, so the requests held are kept in
  // that order and the reservations are followed at arrival. A configuration
  // applied while an SC waits in the input queue can make the bank's
  // outcome differ from the one taken here, so the SC's own answer decides
  // success and the cause only names the failure.
  held_t                   held_q     [        $];
  resv_e                   resv_q     [MAX_NODES];
  logic   [BANK_ROW_W-1:0] resv_row_q [MAX_NODES];
  epoch_t                  epoch_q;
  logic   [           3:0] behind_q;
  logic                    sc_done_q;
  logic                    sc_fail_q;
  resv_e                   sc_cause_q;

  always @(posedge clk_i) begin
    held_t entry;
    logic  older_rmw;
    logic  from_tile;
    if (!rst_ni) begin
      held_q.delete();
      foreach (resv_q[n]) begin
        resv_q[n]     = RESV_NONE;
        resv_row_q[n] = '0;
      end
      epoch_q    <= '0;
      behind_q   <= '0;
      sc_done_q  <= 1'b0;
      sc_fail_q  <= 1'b0;
      sc_cause_q <= RESV_NONE;
    end else begin
      behind_q  <= '0;
      sc_done_q <= 1'b0;
      epoch_q   <= ack_epoch;

      // Younger request against an older read-modify-write of its word
      if (head_in) begin
        older_rmw = 1'b0;
        foreach (held_q[i]) begin
          if (held_q[i].rmw && held_q[i].row == row) begin
            older_rmw = 1'b1;
          end
        end
        behind_q <= {
          older_rmw && (head.op == OP_SC),
          older_rmw && is_amo(head.op),
          older_rmw && (head.op == OP_WRITE),
          older_rmw && ((head.op == OP_READ) || (head.op == OP_LR))
        };
      end

      // SC answer, success as 0 in its natural lanes
      if (rsp_done && held_q.size() != 0) begin
        if (held_q[0].sc && rsp_payload.status == ST_OK) begin
          sc_done_q  <= 1'b1;
          sc_fail_q  <= rsp_payload.data[{held_q[0].offset, 3'b000}];
          sc_cause_q <= held_q[0].cause;
        end
        void'(held_q.pop_front());
      end

      if (head_in) begin
        from_tile    = (head.src.ep == EP_TILE);
        entry        = '0;
        entry.row    = row;
        entry.offset = head.addr[3:0];
        entry.cause  = RESV_NONE;
        entry.rmw    = is_amo(head.op) || ((head.op == OP_WRITE) && (head.size < SZ_64));

        if (head.op == OP_LR && from_tile) begin
          resv_q[head.src.node]     = RESV_SET;
          resv_row_q[head.src.node] = row;
        end

        if (head.op == OP_SC && from_tile) begin
          entry.sc = 1'b1;
          if (resv_q[head.src.node] == RESV_SET) begin
            entry.cause = (resv_row_q[head.src.node] == row) ? RESV_SET : RESV_NONE;
          end else begin
            entry.cause = resv_q[head.src.node];
          end
          entry.rmw             = (entry.cause == RESV_SET);
          resv_q[head.src.node] = RESV_NONE;
        end

        // Every write of the word clears the reservations on it
        if ((head.op == OP_WRITE) || is_amo(head.op) || entry.rmw) begin
          foreach (resv_q[n]) begin
            if (resv_q[n] == RESV_SET && resv_row_q[n] == row) begin
              if (is_amo(head.op)) begin
                resv_q[n] = RESV_AMO;
              end else if (from_tile && (NODE_W'(n) == head.src.node)) begin
                resv_q[n] = RESV_OWN_WRITE;
              end else begin
                resv_q[n] = RESV_WRITE;
              end
            end
          end
        end
        held_q.push_back(entry);
      end

      // A new owner clears every reservation
      if (ack_epoch != epoch_q) begin
        foreach (resv_q[n]) begin
          if (resv_q[n] == RESV_SET) begin
            resv_q[n] = RESV_OWNER;
          end
        end
      end
    end
  end

  c_rmw_then_read :
  cover property (behind_q[0]);
  c_rmw_then_write :
  cover property (behind_q[1]);
  c_rmw_then_amo :
  cover property (behind_q[2]);
  c_rmw_then_sc :
  cover property (behind_q[3]);

  c_resv_sc_success :
  cover property (sc_done_q && !sc_fail_q);
  c_resv_fail_no_resv :
  cover property (sc_done_q && sc_fail_q && sc_cause_q == RESV_NONE);
  c_resv_fail_write :
  cover property (sc_done_q && sc_fail_q && sc_cause_q == RESV_WRITE);
  c_resv_fail_amo :
  cover property (sc_done_q && sc_fail_q && sc_cause_q == RESV_AMO);
  c_resv_fail_owner :
  cover property (sc_done_q && sc_fail_q && sc_cause_q == RESV_OWNER);

endmodule

bind jv_smem_bank jv_smem_bank_cov u_smem_bank_cov (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid  (req_in.valid),
    .req_head   (req_in.head),
    .req_payload(jv_pkg::req_pl_t'(req_in.payload)),
    .req_credit (req_in.credit),
    .rsp_valid  (rsp_out.valid),
    .rsp_tail   (rsp_out.tail),
    .rsp_payload(jv_pkg::rsp_pl_t'(rsp_out.payload)),
    .ack_epoch  (ctrl.ack_epoch)
);
