// ============================================================================
// tb_noc_pkg.sv : Flit tags and payload patterns for network benches
// ============================================================================

package tb_noc_pkg;

  localparam int unsigned MAX_PL_W = 144;

  // Identity of a flit, carried in the low payload bits
  typedef struct packed {
    logic [7:0]  src;
    logic        vc;
    logic [15:0] seq;
    logic [2:0]  idx;
    logic [2:0]  len;
    logic [5:0]  dst;
  } tag_t;

  localparam int unsigned TAG_W = $bits(tag_t);

  // The bits above the tag are a function of the tag, so any corruption or
  // swap of payloads shows as a mismatch at the receiver.
  function automatic logic [MAX_PL_W-1:0] make_payload(tag_t tag);
    logic [159:0] pattern;
    logic [ 63:0] state;
    state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(tag);
    for (int word = 0; word < 5; word++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      pattern[word*32+:32] = state[31:0];
    end
    pattern[TAG_W-1:0] = tag;
    return pattern[MAX_PL_W-1:0];
  endfunction

endpackage
