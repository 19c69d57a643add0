// ============================================================================
// tb_link_tie_rx.sv : Creditless receiver for a link with no sink
// ============================================================================

module tb_link_tie_rx (
    jv_link_if.rx link
);

  assign link.credit = '0;

endmodule
