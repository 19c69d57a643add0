// ============================================================================
// jv_mesh_stop_chk.sv : Bound assertions for jv_mesh_stop
// ============================================================================

module jv_mesh_stop_chk #(
    localparam int unsigned N_VC = jv_pkg::N_VC
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [jv_pkg::NODE_W-1:0] node_i,
    input logic                 tile_rst_i,
    input logic                 tile_iso_i,
    input logic [1:0]           rsp_out_valid,
    input logic [1:0][N_VC-1:0] req_in_credit
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Slot 0 of each side is the tile
  a_no_flit_to_off_tile :
  assert property ((tile_iso_i || tile_rst_i) |-> !rsp_out_valid[0])
  else $error("stop %0d: flit sent toward an isolated or reset tile", node_i);

  a_no_credit_to_off_tile :
  assert property ((tile_iso_i || tile_rst_i) |-> (req_in_credit[0] == '0))
  else $error("stop %0d: credit given to an isolated or reset tile", node_i);

endmodule

bind jv_mesh_stop jv_mesh_stop_chk u_mesh_stop_chk (.*);
