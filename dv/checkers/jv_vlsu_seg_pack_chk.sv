// ============================================================================
// jv_vlsu_seg_pack_chk.sv : Bound assertions for segment store windows
// ============================================================================

module jv_vlsu_seg_pack_chk (
    input logic clk_i,
    input logic rst_ni,

    input logic       step,
    input logic       read,
    input logic       put,
    input logic [2:0] piece,
    input logic [2:0] nf
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Fields of the window being read
  logic [2:0] reads_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else if (step && read) begin
      reads_q <= (piece == nf) ? '0 : reads_q + 1'b1;
    end
  end

  a_field_order :
  assert property (step && read |-> piece == reads_q);

  // Pieces written, taken from the bottom of the full window in order
  logic [2:0] puts_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      puts_q <= '0;
    end else if (step && put) begin
      puts_q <= (piece == nf) ? '0 : puts_q + 1'b1;
    end
  end

  a_put_order :
  assert property (step && put |-> piece == puts_q);

  a_field_in_window :
  assert property (step && (read || put) |-> piece <= nf);

  c_read_and_put :
  cover property (step && read && put);

endmodule

bind jv_vlsu_issue jv_vlsu_seg_pack_chk u_vlsu_seg_pack_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .step  (c_go && is_store && seg_store),
    .read  (c_q.group),
    .put   (c_q.put),
    .piece (c_q.pos[2:0]),
    .nf    (icmd.nf)
);
