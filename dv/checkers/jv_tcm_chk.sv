// ============================================================================
// jv_tcm_chk.sv : Bound assertions for jv_tcm
// ============================================================================

module jv_tcm_chk #(
    parameter int unsigned N_BANKS = 8,
    parameter int unsigned ROW_W   = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                     s_req_valid,
    input logic                                     s_req_ready,
    input jv_pkg::tcm_op_e                          s_req_op,
    input jv_pkg::size_e                            s_req_size,
    input logic            [jv_pkg::TCM_ADDR_W-1:0] s_req_addr,
    input logic            [                  63:0] s_req_wdata,
    input logic            [                   7:0] s_req_wmask,
    input logic                                     s_rsp_valid,
    input logic                                     s_issue,

    input logic                                     v_req_valid,
    input logic                                     v_req_ready,
    input jv_pkg::tcm_op_e                          v_req_op,
    input logic            [jv_pkg::TCM_ADDR_W-1:0] v_req_addr,
    input logic            [                 255:0] v_req_wdata,
    input logic            [                  31:0] v_req_wmask,
    input logic                                     v_rsp_valid,

    input logic [N_BANKS-1:0] bank_en,
    input logic [N_BANKS-1:0] bank_we,
    input logic [        7:0] bank_addr [N_BANKS],
    input logic [  ROW_W-1:0] bank_wdata[N_BANKS]
);

  import jv_pkg::*;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic s_accept;
  logic v_accept;

  assign s_accept = s_req_valid && s_req_ready;
  assign v_accept = v_req_valid && v_req_ready;

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_s_ready_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_req_ready);
  a_v_ready_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !v_req_ready);
  a_s_rsp_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_rsp_valid);
  a_v_rsp_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !v_rsp_valid);

  // ==========================================================================
  // Legal requests
  // ==========================================================================
  a_v_op :
  assert property (v_req_valid |-> v_req_op inside {TOP_READ, TOP_WRITE});
  a_v_align :
  assert property (v_req_valid |-> v_req_addr[4:0] == '0);
  a_s_amo_size :
  assert property (
    s_req_valid && !(s_req_op inside {TOP_READ, TOP_WRITE})
    |-> (s_req_size == SZ_4 && s_req_addr[1:0] == '0)
        || (s_req_size == SZ_8 && s_req_addr[2:0] == '0)
  );

  // ==========================================================================
  // Scalar skid and response order
  // ==========================================================================
  // A scalar request reaches its bank in the cycle of acceptance or waits
  // in the skid register, at most two cycles and alone. Every request is
  // answered exactly two cycles after it reaches its bank, and vector
  // requests exactly two cycles after acceptance, so answers keep the
  // order of requests.
  localparam int unsigned SKID_WAIT = 2;

  logic        s_pend_q;
  logic [2:0]  s_pend_bank_q;
  logic [1:0]  s_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s_pend_q <= 1'b0;
      s_wait_q <= '0;
    end else begin
      s_pend_q <= (s_pend_q || s_accept) && !s_issue;
      s_wait_q <= ((s_pend_q || s_accept) && !s_issue) ? s_wait_q + 2'd1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_accept) begin
      s_pend_bank_q <= s_req_addr[7:5];
    end
  end

  a_s_issue_source :
  assert property (s_issue |-> s_pend_q || s_accept);
  a_s_one_waiting :
  assert property (s_pend_q |-> !s_accept);
  a_s_wait_bound :
  assert property (s_wait_q <= 2'(SKID_WAIT));
  a_s_skid_bank :
  assert property (s_pend_q && v_accept |-> v_req_addr[7:5] != s_pend_bank_q);

  a_s_rsp_follows :
  assert property (s_issue |=> ##1 s_rsp_valid);
  a_v_rsp_follows :
  assert property (v_accept |=> ##1 v_rsp_valid);
  a_s_rsp_caused :
  assert property (s_rsp_valid |-> $past(s_issue, 2) && $past(rst_ni, 2));
  a_v_rsp_caused :
  assert property (v_rsp_valid |-> $past(v_accept, 2) && $past(rst_ni, 2));

  // ==========================================================================
  // No lost write
  // ==========================================================================
  // Each accepted write reaches its bank and row with its enabled bytes.
  // Atomics are checked for the row write only; their data is the ALU's.
  typedef struct packed {
    logic         valid;
    logic         amo;
    logic [2:0]   bank;
    logic [7:0]   row;
    logic [255:0] data;
    logic [31:0]  mask;
  } expect_t;

  expect_t s_next;
  expect_t s_held_q;
  expect_t s_issued;
  expect_t v_next;
  expect_t s_exp_q[2];
  expect_t v_exp_q[2];

  always_comb begin
    s_next       = '0;
    s_next.valid = s_accept && s_req_op != TOP_READ;
    s_next.amo   = !(s_req_op inside {TOP_READ, TOP_WRITE});
    s_next.bank  = s_req_addr[7:5];
    s_next.row   = s_req_addr[15:8];
    s_next.data  = {4{s_req_wdata}};
    s_next.mask  = s_next.amo ? '0 : (32'(s_req_wmask) << (8 * s_req_addr[4:3]));
    v_next       = '0;
    v_next.valid = v_accept && v_req_op == TOP_WRITE;
    v_next.bank  = v_req_addr[7:5];
    v_next.row   = v_req_addr[15:8];
    v_next.data  = v_req_wdata;
    v_next.mask  = v_req_wmask;
  end

  // A request from the skid register writes when it reaches its bank
  always_ff @(posedge clk_i) begin
    if (s_accept) begin
      s_held_q <= s_next;
    end
  end

  always_comb begin
    s_issued       = s_pend_q ? s_held_q : s_next;
    s_issued.valid = s_issue && s_issued.valid;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s_exp_q[0].valid <= 1'b0;
      s_exp_q[1].valid <= 1'b0;
      v_exp_q[0].valid <= 1'b0;
      v_exp_q[1].valid <= 1'b0;
    end else begin
      s_exp_q[0] <= s_issued;
      s_exp_q[1] <= s_exp_q[0];
      v_exp_q[0] <= v_next;
      v_exp_q[1] <= v_exp_q[0];
    end
  end

  function automatic logic bytes_match(logic [255:0] actual, logic [255:0] expected,
                                       logic [31:0] mask);
    for (int unsigned i = 0; i < 32; i++) begin
      if (mask[i] && actual[i*8+:8] != expected[i*8+:8]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Full-row vector writes go to the macro in the accepting cycle
  a_v_full_write :
  assert property (
    v_next.valid && (&v_next.mask)
    |-> bank_en[v_next.bank] && bank_we[v_next.bank] && bank_addr[v_next.bank] == v_next.row
        && bank_wdata[v_next.bank] == v_next.data
  );

  // Partial writes are written back two cycles later
  a_v_rmw_write :
  assert property (
    v_exp_q[1].valid && !(&v_exp_q[1].mask)
    |-> bank_en[v_exp_q[1].bank] && bank_we[v_exp_q[1].bank]
        && bank_addr[v_exp_q[1].bank] == v_exp_q[1].row
        && bytes_match(
      bank_wdata[v_exp_q[1].bank], v_exp_q[1].data, v_exp_q[1].mask
  ));

  a_s_rmw_write :
  assert property (
    s_exp_q[1].valid
    |-> bank_en[s_exp_q[1].bank] && bank_we[s_exp_q[1].bank]
        && bank_addr[s_exp_q[1].bank] == s_exp_q[1].row
        && bytes_match(
      bank_wdata[s_exp_q[1].bank], s_exp_q[1].data, s_exp_q[1].mask
  ));

  // A bank is never granted to both ports in one cycle
  a_one_port_per_bank :
  assert property (s_issue && v_accept
                   |-> (s_pend_q ? s_pend_bank_q : s_req_addr[7:5]) != v_req_addr[7:5]);

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_conflict :
  cover property (s_req_valid && v_req_valid && s_req_addr[7:5] == v_req_addr[7:5]);
  c_both_accept :
  cover property (s_accept && v_accept);
  c_s_amo :
  cover property (s_accept && !(s_req_op inside {TOP_READ, TOP_WRITE}));
  c_s_skid :
  cover property (s_accept && !s_issue);

endmodule

bind jv_tcm jv_tcm_chk u_tcm_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .s_req_valid(scalar.req_valid),
    .s_req_ready(scalar.req_ready),
    .s_req_op   (scalar.req_op),
    .s_req_size (scalar.req_size),
    .s_req_addr (scalar.req_addr),
    .s_req_wdata(scalar.req_wdata),
    .s_req_wmask(scalar.req_wmask),
    .s_rsp_valid(scalar.rsp_valid),
    .s_issue    (s_grant),
    .v_req_valid(vector.req_valid),
    .v_req_ready(vector.req_ready),
    .v_req_op   (vector.req_op),
    .v_req_addr (vector.req_addr),
    .v_req_wdata(vector.req_wdata),
    .v_req_wmask(vector.req_wmask),
    .v_rsp_valid(vector.rsp_valid),
    .bank_en    (bank_en),
    .bank_we    (bank_we),
    .bank_addr  (bank_addr),
    .bank_wdata (bank_wdata)
);
