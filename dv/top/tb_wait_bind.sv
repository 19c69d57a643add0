// ============================================================================
// tb_wait_bind.sv : Wait monitors bound into routers, stops and banks
// ============================================================================

// ============================================================================
// Routers
// ============================================================================
// Output order local, north, south, east, west. A link into a router input
// buffers three request flits, every other link four.
bind jv_router tb_switch_wait #(
    .N_IN     (5),
    .N_OUT    (5),
    .PAYLOAD_W(PAYLOAD_W),
    .KIND     (PAYLOAD_W == jv_pkg::REQ_PL_W ? tb_wait_pkg::SITE_REQ_ROUTER
                                              : tb_wait_pkg::SITE_RSP_ROUTER),
    .DEPTH    (PAYLOAD_W == jv_pkg::REQ_PL_W ? 20'h33334 : 20'h44444)
) u_wait (
    .clk        (clk_i),
    .rst_n      (rst_ni),
    .node       (int'(y_i) * int'(MESH_COLS) + int'(x_i)),
    .in_valid   ({west_i.valid, east_i.valid, south_i.valid, north_i.valid, local_i.valid}),
    .in_vc      ({west_i.vc, east_i.vc, south_i.vc, north_i.vc, local_i.vc}),
    .in_head    ({west_i.head, east_i.head, south_i.head, north_i.head, local_i.head}),
    .in_tail    ({west_i.tail, east_i.tail, south_i.tail, north_i.tail, local_i.tail}),
    .in_dst     ({west_i.dst, east_i.dst, south_i.dst, north_i.dst, local_i.dst}),
    .in_payload ({west_i.payload, east_i.payload, south_i.payload, north_i.payload,
                  local_i.payload}),
    .out_valid  ({west_o.valid, east_o.valid, south_o.valid, north_o.valid, local_o.valid}),
    .out_vc     ({west_o.vc, east_o.vc, south_o.vc, north_o.vc, local_o.vc}),
    .out_head   ({west_o.head, east_o.head, south_o.head, north_o.head, local_o.head}),
    .out_tail   ({west_o.tail, east_o.tail, south_o.tail, north_o.tail, local_o.tail}),
    .out_dst    ({west_o.dst, east_o.dst, south_o.dst, north_o.dst, local_o.dst}),
    .out_payload({west_o.payload, east_o.payload, south_o.payload, north_o.payload,
                  local_o.payload}),
    .out_credit ({west_o.credit, east_o.credit, south_o.credit, north_o.credit, local_o.credit}),
    .out_block  (5'b0)
);

// ============================================================================
// Mesh stops
// ============================================================================
// Request inputs tile, ejection, system port. Outputs injection, bank,
// system port, sync unit.
bind jv_mesh_stop tb_switch_wait #(
    .N_IN     (3),
    .N_OUT    (4),
    .PAYLOAD_W(jv_pkg::REQ_PL_W),
    .KIND     (tb_wait_pkg::SITE_STOP_REQ),
    .DEPTH    (16'h4443)
) u_wait_req (
    .clk        (clk_i),
    .rst_n      (rst_ni),
    .node       (int'(node_i)),
    .in_valid   ({sys_req_i.valid, req_eject_i.valid, tile_req_i.valid}),
    .in_vc      ({sys_req_i.vc, req_eject_i.vc, tile_req_i.vc}),
    .in_head    ({sys_req_i.head, req_eject_i.head, tile_req_i.head}),
    .in_tail    ({sys_req_i.tail, req_eject_i.tail, tile_req_i.tail}),
    .in_dst     ({sys_req_i.dst, req_eject_i.dst, tile_req_i.dst}),
    .in_payload ({sys_req_i.payload, req_eject_i.payload, tile_req_i.payload}),
    .out_valid  ({sync_req_o.valid, sys_req_o.valid, bank_req_o.valid, req_inject_o.valid}),
    .out_vc     ({sync_req_o.vc, sys_req_o.vc, bank_req_o.vc, req_inject_o.vc}),
    .out_head   ({sync_req_o.head, sys_req_o.head, bank_req_o.head, req_inject_o.head}),
    .out_tail   ({sync_req_o.tail, sys_req_o.tail, bank_req_o.tail, req_inject_o.tail}),
    .out_dst    ({sync_req_o.dst, sys_req_o.dst, bank_req_o.dst, req_inject_o.dst}),
    .out_payload({sync_req_o.payload, sys_req_o.payload, bank_req_o.payload,
                  req_inject_o.payload}),
    .out_credit ({sync_req_o.credit, sys_req_o.credit, bank_req_o.credit, req_inject_o.credit}),
    .out_block  (4'b0)
);

// Response inputs ejection, bank, system port, sync unit. Outputs
// injection, tile, system port. The tile output counts as held by the
// controller while the tile domain is in reset or isolated.
bind jv_mesh_stop tb_switch_wait #(
    .N_IN     (4),
    .N_OUT    (3),
    .PAYLOAD_W(jv_pkg::RSP_PL_W),
    .KIND     (tb_wait_pkg::SITE_STOP_RSP),
    .DEPTH    (12'h444)
) u_wait_rsp (
    .clk        (clk_i),
    .rst_n      (rst_ni),
    .node       (int'(node_i)),
    .in_valid   ({sync_rsp_i.valid, sys_rsp_i.valid, bank_rsp_i.valid, rsp_eject_i.valid}),
    .in_vc      ({sync_rsp_i.vc, sys_rsp_i.vc, bank_rsp_i.vc, rsp_eject_i.vc}),
    .in_head    ({sync_rsp_i.head, sys_rsp_i.head, bank_rsp_i.head, rsp_eject_i.head}),
    .in_tail    ({sync_rsp_i.tail, sys_rsp_i.tail, bank_rsp_i.tail, rsp_eject_i.tail}),
    .in_dst     ({sync_rsp_i.dst, sys_rsp_i.dst, bank_rsp_i.dst, rsp_eject_i.dst}),
    .in_payload ({sync_rsp_i.payload, sys_rsp_i.payload, bank_rsp_i.payload,
                  rsp_eject_i.payload}),
    .out_valid  ({sys_rsp_o.valid, tile_rsp_o.valid, rsp_inject_o.valid}),
    .out_vc     ({sys_rsp_o.vc, tile_rsp_o.vc, rsp_inject_o.vc}),
    .out_head   ({sys_rsp_o.head, tile_rsp_o.head, rsp_inject_o.head}),
    .out_tail   ({sys_rsp_o.tail, tile_rsp_o.tail, rsp_inject_o.tail}),
    .out_dst    ({sys_rsp_o.dst, tile_rsp_o.dst, rsp_inject_o.dst}),
    .out_payload({sys_rsp_o.payload, tile_rsp_o.payload, rsp_inject_o.payload}),
    .out_credit ({sys_rsp_o.credit, tile_rsp_o.credit, rsp_inject_o.credit}),
    .out_block  ({1'b0, tile_rst_i | tile_iso_i, 1'b0})
);

// ============================================================================
// Banks
// ============================================================================
bind jv_smem_bank tb_bank_wait u_wait (
    .clk        (clk_i),
    .rst_n      (rst_ni),
    .node       (int'(node_i)),
    .req_valid  (req_in.valid),
    .req_head   (req_in.head),
    .req_payload(req_in.payload),
    .rsp_valid  (rsp_out.valid),
    .rsp_tail   (rsp_out.tail),
    .rsp_dst    (rsp_out.dst),
    .cfg        (ctrl.cfg),
    .ack_epoch  (ctrl.ack_epoch)
);
