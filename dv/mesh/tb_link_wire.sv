// ============================================================================
// tb_link_wire.sv : Joins a router output to a neighbour input
// ============================================================================

module tb_link_wire (
    jv_link_if.rx from_link,
    jv_link_if.tx to_link
);

  assign to_link.valid    = from_link.valid;
  assign to_link.vc       = from_link.vc;
  assign to_link.head     = from_link.head;
  assign to_link.tail     = from_link.tail;
  assign to_link.dst      = from_link.dst;
  assign to_link.payload  = from_link.payload;
  assign from_link.credit = to_link.credit;

endmodule
