// ============================================================================
// jv_iso.sv : Isolation clamp for power-gated domain outputs
// ============================================================================

module jv_iso #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] CLAMP = '0
) (
    input  logic             iso_i,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] data_o
);

  assign data_o = iso_i ? CLAMP : data_i;

endmodule
