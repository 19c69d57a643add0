// ============================================================================
// jv_link_if.sv : Mesh link with per-VC credit return
// ============================================================================

interface jv_link_if #(
    parameter int unsigned PAYLOAD_W = jv_pkg::REQ_PL_W
);

  logic                        valid;
  logic                        vc;
  logic                        head;
  logic                        tail;
  jv_pkg::dest_t               dst;
  logic [PAYLOAD_W-1:0]        payload;
  logic [jv_pkg::N_VC-1:0]     credit;

  modport tx(output valid, output vc, output head, output tail, output dst, output payload,
             input credit);

  modport rx(input valid, input vc, input head, input tail, input dst, input payload,
             output credit);

  modport mon(input valid, input vc, input head, input tail, input dst, input payload,
              input credit);

endinterface
