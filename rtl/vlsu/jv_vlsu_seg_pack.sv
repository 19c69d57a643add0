// ============================================================================
// jv_vlsu_seg_pack.sv : Segment store window packing
// ============================================================================

module jv_vlsu_seg_pack
  import jv_vec_pkg::*;
  import jv_vlsu_pkg::*;
(
    input logic clk_i,

    input  logic               step_i,
    input  logic               read_i,
    input  logic               put_i,
    input  logic [        2:0] piece_i,
    input  logic [        2:0] nf_i,
    input  logic [        1:0] elem_log2_i,
    input  logic [   VLEN-1:0] field_i,
    input  logic [GROUP_B-1:0] field_be_i,
    output logic [   VLEN-1:0] piece_o,
    output logic [GROUP_B-1:0] piece_be_o
);

  // ==========================================================================
  // Window being read
  // ==========================================================================
  // Every field of a window is read once before the window is written, so
  // the bytes of each field are simply replaced and nothing is cleared
  localparam int unsigned WINDOW_B = SEG_PIECES * GROUP_B;

  logic [SEG_WINDOW_W-1:0] window_q;
  logic [    WINDOW_B-1:0] window_be_q;
  logic [SEG_WINDOW_W-1:0] placed;
  logic [    WINDOW_B-1:0] placed_be;
  logic [    WINDOW_B-1:0] field_bytes;
  logic [SEG_WINDOW_W-1:0] window_next;
  logic [    WINDOW_B-1:0] window_be_next;

  assign placed      = seg_place(field_i, piece_i, nf_i, elem_log2_i);
  assign placed_be   = seg_place_be(field_be_i, piece_i, nf_i, elem_log2_i);
  assign field_bytes = seg_place_be('1, piece_i, nf_i, elem_log2_i);

  always_comb begin
    for (int b = 0; b < WINDOW_B; b++) begin
      window_next[8*b+:8] = field_bytes[b] ? placed[8*b+:8] : window_q[8*b+:8];
      window_be_next[b]   = field_bytes[b] ? placed_be[b] : window_be_q[b];
    end
  end

  // ==========================================================================
  // Window being written
  // ==========================================================================
  // The last field read completes the window, which the writes of the next
  // window's reads then take piece by piece. Pieces are put in order, so the
  // window moves down by one piece with every put and the piece written
  // leaves a flip-flop without a select.
  logic [SEG_PIECES-1:0][   VLEN-1:0] full_q;
  logic [SEG_PIECES-1:0][GROUP_B-1:0] full_be_q;

  always_ff @(posedge clk_i) begin
    if (step_i && read_i) begin
      window_q    <= window_next;
      window_be_q <= window_be_next;
    end
    if (step_i && read_i && piece_i == nf_i) begin
      full_q    <= window_next;
      full_be_q <= window_be_next;
    end else if (step_i && put_i) begin
      full_q    <= {VLEN'(0), full_q[SEG_PIECES-1:1]};
      full_be_q <= {GROUP_B'(0), full_be_q[SEG_PIECES-1:1]};
    end
  end

  assign piece_o    = put_i ? full_q[0] : '0;
  assign piece_be_o = put_i ? full_be_q[0] : '0;

endmodule
