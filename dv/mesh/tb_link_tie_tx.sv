// ============================================================================
// tb_link_tie_tx.sv : Idle sender for a link with no source
// ============================================================================

module tb_link_tie_tx (
    jv_link_if.tx link
);

  assign link.valid   = 1'b0;
  assign link.vc      = 1'b0;
  assign link.head    = 1'b0;
  assign link.tail    = 1'b0;
  assign link.dst     = '0;
  assign link.payload = '0;

endmodule
