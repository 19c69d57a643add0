// ============================================================================
// jv_node_empty.sv : Port shell of jv_node for the array level
// ============================================================================

// Same parameters and ports as rtl/top/jv_node.sv. syn/blackbox.tcl turns it
// into a box, so the array level elaborates no router, bank or tile.
module jv_node #(
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned MESH_ROWS = 4,
    parameter bit          HAS_SYS   = 1'b0,
    parameter bit          HAS_SYNC  = 1'b0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,

    input  logic [jv_pkg::COORD_W-1:0]  x_i,
    input  logic [jv_pkg::COORD_W-1:0]  y_i,

    jv_link_if.rx                       req_north_i,
    jv_link_if.tx                       req_north_o,
    jv_link_if.rx                       req_south_i,
    jv_link_if.tx                       req_south_o,
    jv_link_if.rx                       req_east_i,
    jv_link_if.tx                       req_east_o,
    jv_link_if.rx                       req_west_i,
    jv_link_if.tx                       req_west_o,

    jv_link_if.rx                       rsp_north_i,
    jv_link_if.tx                       rsp_north_o,
    jv_link_if.rx                       rsp_south_i,
    jv_link_if.tx                       rsp_south_o,
    jv_link_if.rx                       rsp_east_i,
    jv_link_if.tx                       rsp_east_o,
    jv_link_if.rx                       rsp_west_i,
    jv_link_if.tx                       rsp_west_o,

    jv_link_if.rx                       sys_req_i,
    jv_link_if.tx                       sys_req_o,
    jv_link_if.rx                       sys_rsp_i,
    jv_link_if.tx                       sys_rsp_o,

    jv_link_if.tx                       sync_req_o,
    jv_link_if.rx                       sync_rsp_i,

    jv_tile_ctrl_if.node                tile_ctrl,
    jv_bank_ctrl_if.bank                bank_ctrl,

    input  logic                        irq_ext_i
);
endmodule
