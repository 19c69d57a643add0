// ============================================================================
// jv_tile_empty.sv : Port shell of jv_tile for the node level
// ============================================================================

// Same parameters and ports as rtl/top/jv_tile.sv. syn/blackbox.tcl turns it
// into a box, so the node level elaborates none of the tile's units.
module jv_tile #(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic [jv_pkg::NODE_W-1:0]  node_i,

    jv_link_if.tx                      req_out,
    jv_link_if.rx                      rsp_in,
    jv_tile_ctrl_if.tile               ctrl,

    input  logic                       irq_ext_i
);
endmodule
