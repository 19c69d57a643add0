// ============================================================================
// jv_vlsu_pkg.sv : Load-store unit types and layout conversion
// ============================================================================

package jv_vlsu_pkg;

  import jv_vec_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned N_SLOTS = MEM_INFLIGHT;
  localparam int unsigned SLOT_W = $clog2(N_SLOTS);
  localparam int unsigned GROUP_B = VLENB;
  localparam int unsigned GROUP_IDX_W = 4;
  localparam int unsigned CHUNK_W = 5;
  localparam int unsigned WORD_B = 64;
  localparam int unsigned WORD_W = 8 * WORD_B;
  localparam int unsigned RET_DEPTH = 56;
  localparam int unsigned TCM_DEPTH = 5;
  localparam int unsigned USE_W = 7;
  localparam int unsigned ESTIMATE_W = 12;
  localparam int unsigned UNSENT_W = ESTIMATE_W + SLOT_W;
  localparam int unsigned SEG_PIECES = 8;
  localparam int unsigned SEG_WINDOW_W = SEG_PIECES * VLEN;

  typedef logic [SLOT_W-1:0] slot_t;

  // ==========================================================================
  // Command as held in a slot
  // ==========================================================================
  // layout is the register layout of the data. elem_log2 is the element size
  // in memory, zero for the mask layout, where one element is a byte of
  // eight mask bits.
  typedef struct packed {
    logic [VID_W-1:0]       id;
    logic                   store;
    logic                   row;
    logic                   check;
    logic                   ff;
    logic                   indexed;
    logic                   strided;
    ew_e                    layout;
    logic [1:0]             elem_log2;
    logic [1:0]             idx_log2;
    logic [2:0]             nf;
    logic [1:0]             regs_log2;
    logic [VREG_W-1:0]      vd;
    logic [VREG_W-1:0]      vs2;
    logic                   vm;
    logic [VL_W-1:0]        evl;
    logic [VL_W-1:0]        vstart;
    logic                   empty;
    logic [63:0]            base;
    logic [63:0]            stride;
    logic                   remote;
    logic [GROUP_IDX_W-1:0] g0;
    logic [GROUP_IDX_W-1:0] glast;
  } slot_cmd_t;

  // ==========================================================================
  // Access items and return entries
  // ==========================================================================
  typedef enum logic [1:0] {
    IT_ELEM  = 2'd0,
    IT_CHUNK = 2'd1,
    IT_END   = 2'd2
  } item_kind_e;

  // A probe item is checked and then dropped. Checked segment stores send
  // every field of a segment as a probe first, so that a fault in any field
  // stops the segment before its first field is written.
  //
  // An element item carries up to four elements of one aligned group of four,
  // all in the 32-byte block of addr. lanes marks them and offs holds their
  // offsets in the block. addr and elem name the lowest of them.
  //
  // A chunk is one 32-byte aligned block of a unit-stride stream. group is
  // set on a load chunk that completes register vreg and on a store chunk
  // that reads it. be then holds the byte enables of vreg in memory order.
  //
  // In a segment stream pos holds the piece of the window. A segment store
  // chunk reads field pos of one window and writes the chunk that ends with
  // piece pos of the window before, which put marks as present.
  typedef struct packed {
    slot_t              slot;
    item_kind_e         kind;
    logic [63:0]        addr;
    logic [VL_W-1:0]    elem;
    logic [VREG_W-1:0]  vreg;
    logic [4:0]         pos;
    logic               group;
    logic               first;
    logic               put;
    logic               phantom;
    logic               remote;
    logic               probe;
    logic [GROUP_B-1:0] be;
    logic [3:0]         lanes;
    logic [3:0][4:0]    offs;
  } item_t;

  typedef struct packed {
    slot_t              slot;
    item_kind_e         kind;
    logic               remote;
    logic               phantom;
    logic [5:0]         offset;
    logic [VREG_W-1:0]  vreg;
    logic [4:0]         pos;
    logic               group;
    logic [GROUP_B-1:0] be;
  } ret_t;

  // An element entry has no byte enables and keeps its group of four, lanes
  // and offsets in that field instead
  typedef struct packed {
    logic [VL_W-3:0] quad;
    logic [3:0]      lanes;
    logic [3:0][4:0] offs;
  } elem_info_t;

  // Remote request waiting for its response
  // check marks a load of a checked command, whose errors are precise faults
  typedef struct packed {
    logic             store;
    logic             check;
    logic             multi;
    logic [1:0]       chunk;
    logic [USE_W-1:0] uses;
    logic [31:0]      addr;
  } outst_t;

  // ==========================================================================
  // Layout conversion
  // ==========================================================================
  // Element j of width w bytes sits at byte 8 (j mod 4) + w (j / 4) of the
  // lane-ordered register. Mask bit i sits at bit 64 (i mod 4) + i / 4.
  function automatic logic [VLEN-1:0] mem_to_lane(logic [VLEN-1:0] mem, ew_e layout);
    logic [VLEN-1:0] lane;
    lane = '0;
    unique case (layout)
      EW_8: begin
        for (int j = 0; j < 32; j++) lane[8*(8*(j%4)+(j/4))+:8] = mem[8*j+:8];
      end
      EW_16: begin
        for (int j = 0; j < 16; j++) lane[8*(8*(j%4)+2*(j/4))+:16] = mem[16*j+:16];
      end
      EW_32: begin
        for (int j = 0; j < 8; j++) lane[8*(8*(j%4)+4*(j/4))+:32] = mem[32*j+:32];
      end
      EW_64: begin
        lane = mem;
      end
      default: begin
        for (int l = 0; l < 4; l++) begin
          for (int k = 0; k < 64; k++) lane[64*l+k] = mem[4*k+l];
        end
      end
    endcase
    return lane;
  endfunction

  function automatic logic [VLEN-1:0] lane_to_mem(logic [VLEN-1:0] lane, ew_e layout);
    logic [VLEN-1:0] mem;
    mem = '0;
    unique case (layout)
      EW_8: begin
        for (int j = 0; j < 32; j++) mem[8*j+:8] = lane[8*(8*(j%4)+(j/4))+:8];
      end
      EW_16: begin
        for (int j = 0; j < 16; j++) mem[16*j+:16] = lane[8*(8*(j%4)+2*(j/4))+:16];
      end
      EW_32: begin
        for (int j = 0; j < 8; j++) mem[32*j+:32] = lane[8*(8*(j%4)+4*(j/4))+:32];
      end
      EW_64: begin
        mem = lane;
      end
      default: begin
        for (int l = 0; l < 4; l++) begin
          for (int k = 0; k < 64; k++) mem[4*k+l] = lane[64*l+k];
        end
      end
    endcase
    return mem;
  endfunction

  // Byte enables. A lane byte of the mask layout holds bits of four memory
  // bytes, so it is written when any of them is, and the bits of the others
  // are written as zero. The VRF has no bit enables to avoid this.
  function automatic logic [GROUP_B-1:0] be_to_lane(logic [GROUP_B-1:0] mem, ew_e layout);
    logic [GROUP_B-1:0] lane;
    lane = '0;
    unique case (layout)
      EW_8: begin
        for (int j = 0; j < 32; j++) lane[8*(j%4)+(j/4)] = mem[j];
      end
      EW_16: begin
        for (int j = 0; j < 16; j++) lane[8*(j%4)+2*(j/4)+:2] = mem[2*j+:2];
      end
      EW_32: begin
        for (int j = 0; j < 8; j++) lane[8*(j%4)+4*(j/4)+:4] = mem[4*j+:4];
      end
      EW_64: begin
        lane = mem;
      end
      default: begin
        for (int k = 0; k < 8; k++) begin
          for (int l = 0; l < 4; l++) lane[8*l+k] = |mem[4*k+:4];
        end
      end
    endcase
    return lane;
  endfunction

  // ==========================================================================
  // Segment streams
  // ==========================================================================
  // A unit-stride segment access that passed the core's range check moves
  // as a stream of 32-byte chunks, like a unit-stride access. Only the mode
  // fields of the command are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic seg_chunked(slot_cmd_t cmd);
    return (cmd.nf != '0) && !cmd.indexed && !cmd.strided && !cmd.check;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Field register of a segment window in memory order. The window holds
  // nf + 1 registers of segments in memory order, so element e of field f
  // is its element e (nf + 1) + f.
  function automatic logic [VLEN-1:0] seg_field(logic [SEG_WINDOW_W-1:0] window, logic [2:0] field,
                                                logic [2:0] nf, logic [1:0] elem_log2);
    logic [SEG_WINDOW_W-1:0] shifted;
    logic [        VLEN-1:0] field_mem;
    shifted   = window >> {6'(field) << elem_log2, 3'd0};
    field_mem = '0;
    for (int n = 1; n < 8; n++) begin
      if (nf == 3'(n)) begin
        unique case (elem_log2)
          2'd0: for (int e = 0; e < 32; e++) field_mem[8*e+:8] = shifted[8*e*(n+1)+:8];
          2'd1: for (int e = 0; e < 16; e++) field_mem[16*e+:16] = shifted[16*e*(n+1)+:16];
          2'd2: for (int e = 0; e < 8; e++) field_mem[32*e+:32] = shifted[32*e*(n+1)+:32];
          default: for (int e = 0; e < 4; e++) field_mem[64*e+:64] = shifted[64*e*(n+1)+:64];
        endcase
      end
    end
    return field_mem;
  endfunction

  // Field register placed in a segment window, the inverse of seg_field.
  // Byte enables mark the bytes of the field.
  function automatic logic [SEG_WINDOW_W-1:0] seg_place(
      logic [VLEN-1:0] field_mem, logic [2:0] field, logic [2:0] nf, logic [1:0] elem_log2);
    logic [SEG_WINDOW_W-1:0] spread;
    spread = '0;
    for (int n = 1; n < 8; n++) begin
      if (nf == 3'(n)) begin
        unique case (elem_log2)
          2'd0: for (int e = 0; e < 32; e++) spread[8*e*(n+1)+:8] = field_mem[8*e+:8];
          2'd1: for (int e = 0; e < 16; e++) spread[16*e*(n+1)+:16] = field_mem[16*e+:16];
          2'd2: for (int e = 0; e < 8; e++) spread[32*e*(n+1)+:32] = field_mem[32*e+:32];
          default: for (int e = 0; e < 4; e++) spread[64*e*(n+1)+:64] = field_mem[64*e+:64];
        endcase
      end
    end
    return spread << {6'(field) << elem_log2, 3'd0};
  endfunction

  function automatic logic [SEG_PIECES*GROUP_B-1:0] seg_place_be(
      logic [GROUP_B-1:0] field_be, logic [2:0] field, logic [2:0] nf, logic [1:0] elem_log2);
    logic [SEG_PIECES*GROUP_B-1:0] spread;
    spread = '0;
    for (int n = 1; n < 8; n++) begin
      if (nf == 3'(n)) begin
        unique case (elem_log2)
          2'd0: for (int e = 0; e < 32; e++) spread[e*(n+1)] = field_be[e];
          2'd1: for (int e = 0; e < 16; e++) spread[2*e*(n+1)+:2] = field_be[2*e+:2];
          2'd2: for (int e = 0; e < 8; e++) spread[4*e*(n+1)+:4] = field_be[4*e+:4];
          default: for (int e = 0; e < 4; e++) spread[8*e*(n+1)+:8] = field_be[8*e+:8];
        endcase
      end
    end
    return spread << (6'(field) << elem_log2);
  endfunction

  // Registers base .. base + 2^regs_log2 - 1, wrapping at 32
  function automatic logic [N_VREGS-1:0] reg_span(logic [VREG_W-1:0] base, logic [1:0] regs_log2);
    logic [2*N_VREGS-1:0] wide;
    wide = {{N_VREGS{1'b0}}, N_VREGS'((33'd1 << (6'd1 << regs_log2)) - 33'd1)} << base;
    return wide[N_VREGS-1:0] | wide[2*N_VREGS-1:N_VREGS];
  endfunction

  // Mask bits in element order from the lane-ordered v0
  function automatic logic [VLEN-1:0] mask_linear(logic [VLEN-1:0] v0);
    logic [VLEN-1:0] linear;
    for (int l = 0; l < 4; l++) begin
      for (int k = 0; k < 64; k++) linear[4*k+l] = v0[64*l+k];
    end
    return linear;
  endfunction

endpackage
