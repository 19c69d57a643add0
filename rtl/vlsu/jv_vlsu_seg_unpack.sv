// ============================================================================
// jv_vlsu_seg_unpack.sv : Segment load window unpacking
// ============================================================================

module jv_vlsu_seg_unpack
  import jv_vec_pkg::*;
  import jv_vlsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            put_i,
    input logic [     2:0] piece_i,
    input logic [VLEN-1:0] piece_data_i,

    input  logic               load_i,
    input  logic [ VREG_W-1:0] base_i,
    input  logic [GROUP_B-1:0] be_i,
    input  logic [  VID_W-1:0] id_i,
    input  logic [        2:0] nf_i,
    input  logic [        1:0] regs_log2_i,
    input  logic [        1:0] elem_log2_i,
    input  ew_e                layout_i,
    output logic               free_o,

    output logic               valid_o,
    input  logic               gnt_i,
    output logic [  VID_W-1:0] id_o,
    output logic [ VREG_W-1:0] reg_o,
    output logic [   VLEN-1:0] data_o,
    output logic [GROUP_B-1:0] be_o
);

  // ==========================================================================
  // Window being read
  // ==========================================================================
  logic [SEG_PIECES-1:0][VLEN-1:0] window_q;
  logic [SEG_PIECES-1:0][VLEN-1:0] window_full;

  always_comb begin
    window_full          = window_q;
    window_full[piece_i] = piece_data_i;
  end

  always_ff @(posedge clk_i) begin
    if (put_i) begin
      window_q[piece_i] <= piece_data_i;
    end
  end

  // ==========================================================================
  // Window being written
  // ==========================================================================
  // The piece that completes a window moves it here, and its field registers
  // leave one per grant while the next window fills
  logic                            drain_valid_q;
  logic [SEG_PIECES-1:0][VLEN-1:0] drain_q;
  logic [    VREG_W-1:0]           base_q;
  logic [   GROUP_B-1:0]           be_q;
  logic [     VID_W-1:0]           id_q;
  logic [           2:0]           nf_q;
  logic [           1:0]           regs_log2_q;
  logic [           1:0]           elem_log2_q;
  ew_e                             layout_q;
  logic [           2:0]           field_q;
  logic                            last;

  assign last   = (field_q == nf_q);
  assign free_o = !drain_valid_q || (last && gnt_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drain_valid_q <= 1'b0;
    end else if (load_i) begin
      drain_valid_q <= 1'b1;
    end else if (gnt_i && last) begin
      drain_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      drain_q     <= window_full;
      base_q      <= base_i;
      be_q        <= be_i;
      id_q        <= id_i;
      nf_q        <= nf_i;
      regs_log2_q <= regs_log2_i;
      elem_log2_q <= elem_log2_i;
      layout_q    <= layout_i;
      field_q     <= '0;
    end else if (gnt_i) begin
      field_q <= field_q + 1'b1;
    end
  end

  assign valid_o = drain_valid_q;
  assign id_o    = id_q;
  assign reg_o   = base_q + VREG_W'({2'd0, field_q} << regs_log2_q);
  assign data_o  = mem_to_lane(seg_field(drain_q, field_q, nf_q, elem_log2_q), layout_q);
  assign be_o    = be_to_lane(be_q, layout_q);

endmodule
