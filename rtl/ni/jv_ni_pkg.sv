// ============================================================================
// jv_ni_pkg.sv : Network interface ports, tag pools and flit types
// ============================================================================

package jv_ni_pkg;

  import jv_pkg::*;

  // ==========================================================================
  // Requester ports
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned N_PORTS   = 3;
  localparam int unsigned PORT_W    = 2;

  localparam logic [PORT_W-1:0] PORT_ICACHE = 2'd0;
  localparam logic [PORT_W-1:0] PORT_LSU    = 2'd1;
  localparam logic [PORT_W-1:0] PORT_VLSU   = 2'd2;
  // verilog_format: on

  // Requests are held as one 64-byte word image with a byte mask
  // verilog_format: off
  localparam int unsigned LINE_W      = WORD_BYTES * 8;
  localparam int unsigned LINE_MASK_W = WORD_BYTES;
  // verilog_format: on

  // ==========================================================================
  // Tag pools
  // ==========================================================================
  // Network tags 0-15 belong to the VLSU, 16-17 to the instruction cache and
  // 20-23 to the scalar LSU, so the port follows from the tag bits alone.
  // verilog_format: off
  localparam int unsigned VLSU_TAGS   = 16;
  localparam int unsigned ICACHE_TAGS = 2;
  localparam int unsigned LSU_TAGS    = 4;
  localparam int unsigned MAX_IDX_W   = 4;

  localparam logic [TAG_W-1:0] VLSU_TAG_BASE   = 5'd0;
  localparam logic [TAG_W-1:0] ICACHE_TAG_BASE = 5'd16;
  localparam logic [TAG_W-1:0] LSU_TAG_BASE    = 5'd20;
  // verilog_format: on

  typedef struct packed {
    logic                 valid;
    logic [PORT_W-1:0]    port;
    logic [MAX_IDX_W-1:0] idx;
  } tag_map_t;

  function automatic tag_map_t tag_decode(logic [TAG_W-1:0] tag);
    tag_map_t map;
    map.valid = 1'b1;
    map.port  = PORT_VLSU;
    map.idx   = tag[3:0];
    if (tag[4]) begin
      map.idx = {2'b00, tag[1:0]};
      if (tag[3:1] == 3'b000) begin
        map.port = PORT_ICACHE;
      end else if (tag[3:2] == 2'b01) begin
        map.port = PORT_LSU;
      end else begin
        map.valid = 1'b0;
      end
    end
    return map;
  endfunction

  function automatic logic [TAG_W-1:0] tag_encode(logic [PORT_W-1:0] port,
                                                  logic [MAX_IDX_W-1:0] idx);
    case (port)
      PORT_ICACHE: return ICACHE_TAG_BASE | TAG_W'(idx[0]);
      PORT_LSU:    return LSU_TAG_BASE | TAG_W'(idx[1:0]);
      default:     return VLSU_TAG_BASE | TAG_W'(idx);
    endcase
  endfunction

  // ==========================================================================
  // Flits
  // ==========================================================================
  // The DRAM window is the only region with address bit 31 set and the only
  // one reached through the system port, so the bit alone gives the request VC
  // before the window check.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic addr_vc(logic [PADDR_W-1:0] addr);
    return addr[31];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [2:0] req_flits(op_e op, size_e size);
    return req_data_flits(op, size) + 3'd1;
  endfunction

  // Request flit as held in the injection queue
  typedef struct packed {
    logic    vc;
    logic    head;
    logic    tail;
    dest_t   dst;
    req_pl_t payload;
  } req_flit_t;

endpackage
