// ============================================================================
// jv_ref_bank_mon.sv : Bank request and response link monitor
// ============================================================================

module jv_ref_bank_mon
  import jv_pkg::*;
  import jv_ref_pkg::*;
#(
    parameter int unsigned NODE = 0
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                req_valid,
    input logic                req_vc,
    input logic                req_head,
    input logic                req_tail,
    input dest_t               req_dst,
    input logic [REQ_PL_W-1:0] req_payload,
    input logic                rsp_valid,
    input logic                rsp_vc,
    input logic                rsp_head,
    input logic                rsp_tail,
    input dest_t               rsp_dst,
    input logic [RSP_PL_W-1:0] rsp_payload
);

  jv_ref_model   model;
  req_pl_t       req_flit;
  rsp_pl_t       rsp_flit;
  jv_ref_req_pkt req_open[N_VC];
  jv_ref_rsp_pkt rsp_open[N_VC];

  initial begin
    model = jv_ref_model::get();
  end

  // ==========================================================================
  // Packet reassembly per VC
  // ==========================================================================
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int v = 0; v < N_VC; v++) begin
        req_open[v] = null;
        rsp_open[v] = null;
      end
    end else begin

      req_flit = req_pl_t'(req_payload);
      rsp_flit = rsp_pl_t'(rsp_payload);

      // Request link into the bank
      if (req_valid) begin
        if (req_head) begin
          if (req_open[req_vc] != null) begin
            model.fail($sformatf("bank %0d: request head inside an open packet on VC %0d",
                                 NODE, req_vc));
          end
          req_open[req_vc]      = new();
          req_open[req_vc].head = req_head_t'(req_flit.data);
          req_open[req_vc].vc   = req_vc;
          req_open[req_vc].dst  = req_dst;
          if (req_flit.mask != '0) begin
            model.fail($sformatf("bank %0d: request head with a byte mask", NODE));
          end
        end else if (req_open[req_vc] == null) begin
          model.fail($sformatf("bank %0d: request flit without a head on VC %0d", NODE,
                               req_vc));
        end else begin
          req_open[req_vc].flits.push_back(req_flit);
          if (req_dst != req_open[req_vc].dst) begin
            model.fail($sformatf("bank %0d: destination changes inside a request", NODE));
          end
        end
        if (req_tail && req_open[req_vc] != null) begin
          model.bank_request(NODE, req_open[req_vc]);
          req_open[req_vc] = null;
        end
      end

      // Response link out of the bank
      if (rsp_valid) begin
        if (rsp_head) begin
          if (rsp_open[rsp_vc] != null) begin
            model.fail($sformatf("bank %0d: response head inside an open packet on VC %0d",
                                 NODE, rsp_vc));
          end
          rsp_open[rsp_vc]     = new();
          rsp_open[rsp_vc].dst = rsp_dst;
        end
        if (rsp_open[rsp_vc] == null) begin
          model.fail($sformatf("bank %0d: response flit without a head on VC %0d", NODE,
                               rsp_vc));
        end else begin
          rsp_open[rsp_vc].flits.push_back(rsp_flit);
          if (rsp_dst != rsp_open[rsp_vc].dst) begin
            model.fail($sformatf("bank %0d: destination changes inside a response", NODE));
          end
          if (rsp_tail) begin
            model.bank_response(NODE, rsp_open[rsp_vc]);
            rsp_open[rsp_vc] = null;
          end else if (rsp_open[rsp_vc].flits.size() >= 4) begin
            model.fail($sformatf("bank %0d: response longer than four flits", NODE));
          end
        end
      end
    end
  end

endmodule
