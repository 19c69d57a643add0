// ============================================================================
// jv_pmp_check.sv : PMP check of one byte range
// ============================================================================

module jv_pmp_check #(
    parameter int unsigned N_ENTRIES   = 8,
    // Set where lo_i and hi_i always lie in one four-byte granule
    parameter bit          ONE_GRANULE = 1'b0
) (
    input  logic [N_ENTRIES-1:0][7:0]  cfg_i,
    input  logic [N_ENTRIES-1:0][53:0] addr_i,
    // Effective privilege of the access is M
    input  logic                       priv_m_i,
    // First and last byte of the access, both in one eight-byte block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [63:0]                lo_i,
    input  logic [63:0]                hi_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       need_r_i,
    input  logic                       need_w_i,
    input  logic                       need_x_i,
    output logic                       ok_o
);

  // ==========================================================================
  // Configuration fields
  // ==========================================================================
  localparam int unsigned CFG_R = 0;
  localparam int unsigned CFG_W = 1;
  localparam int unsigned CFG_X = 2;
  localparam int unsigned CFG_L = 7;

  localparam logic [1:0] A_OFF   = 2'd0;
  localparam logic [1:0] A_TOR   = 2'd1;
  localparam logic [1:0] A_NA4   = 2'd2;
  localparam logic [1:0] A_NAPOT = 2'd3;

  // Bounds are compared in four-byte granules. Accesses that pass the range
  // test lie below 4 GiB, so a granule index has 30 bits.
  localparam int unsigned AW = 54;
  localparam int unsigned GW = 30;

  // Granule below a pmpaddr value
  function automatic logic below(logic [GW-1:0] granule, logic [AW-1:0] bound);
    return (bound[AW-1:GW] != '0) || (granule < bound[GW-1:0]);
  endfunction

  // Granule inside a naturally aligned region
  function automatic logic in_region(logic [GW-1:0] granule, logic [AW-1:0] bound,
                                  logic [AW-1:0] care);
    return ((({{(AW - GW) {1'b0}}, granule} ^ bound) & care) == '0);
  endfunction

  // ==========================================================================
  // Range sanity
  // ==========================================================================
  logic          range_ok;
  logic [GW-1:0] granule_lo;
  logic [GW-1:0] granule_hi;

  if (ONE_GRANULE) begin : g_one
    assign range_ok   = (lo_i[63:32] == '0);
    assign granule_hi = lo_i[31:2];
  end else begin : g_two
    assign range_ok   = (lo_i[63:32] == '0) && (hi_i[63:32] == '0) && (hi_i[31:0] >= lo_i[31:0]);
    assign granule_hi = hi_i[31:2];
  end

  assign granule_lo = lo_i[31:2];

  // ==========================================================================
  // Entry matches
  // ==========================================================================
  // A NAPOT value with t trailing ones covers 2^(t+1) granules, so the bits
  // that must match start above the lowest zero. NA4 compares every bit.
  // The range spans at most two granules, so it overlaps an entry exactly
  // when its first or last granule lies inside.
  logic [N_ENTRIES-1:0][AW-1:0] care;
  logic [N_ENTRIES-1:0]         below_lo;
  logic [N_ENTRIES-1:0]         below_hi;
  logic [N_ENTRIES-1:0]         lo_in;
  logic [N_ENTRIES-1:0]         hi_in;
  logic [N_ENTRIES-1:0]         perm_ok;

  always_comb begin
    for (int i = 0; i < N_ENTRIES; i++) begin
      logic [AW-1:0] size_mask;
      size_mask   = addr_i[i] ^ (addr_i[i] + AW'(1));
      care[i]     = (cfg_i[i][4:3] == A_NAPOT) ? ~size_mask : '1;
      below_lo[i] = below(granule_lo, addr_i[i]);
      below_hi[i] = below(granule_hi, addr_i[i]);
    end
  end

  always_comb begin
    for (int i = 0; i < N_ENTRIES; i++) begin
      logic base_lo;
      logic base_hi;
      base_lo = (i == 0) ? 1'b1 : !below_lo[(i == 0) ? 0 : i-1];
      base_hi = (i == 0) ? 1'b1 : !below_hi[(i == 0) ? 0 : i-1];
      unique case (cfg_i[i][4:3])
        A_TOR: begin
          lo_in[i] = base_lo && below_lo[i];
          hi_in[i] = base_hi && below_hi[i];
        end
        A_NA4, A_NAPOT: begin
          lo_in[i] = in_region(granule_lo, addr_i[i], care[i]);
          hi_in[i] = in_region(granule_hi, addr_i[i], care[i]);
        end
        A_OFF: begin
          lo_in[i] = 1'b0;
          hi_in[i] = 1'b0;
        end
      endcase
      perm_ok[i] = (priv_m_i && !cfg_i[i][CFG_L]) ||
                   ((!need_r_i || cfg_i[i][CFG_R]) &&
                    (!need_w_i || cfg_i[i][CFG_W]) &&
                    (!need_x_i || cfg_i[i][CFG_X]));
    end
  end

  // ==========================================================================
  // Lowest overlapping entry decides
  // ==========================================================================
  always_comb begin
    ok_o = priv_m_i;
    for (int i = N_ENTRIES - 1; i >= 0; i--) begin
      if (lo_in[i] || hi_in[i]) begin
        ok_o = lo_in[i] && hi_in[i] && perm_ok[i];
      end
    end
    ok_o = ok_o && range_ok;
  end

endmodule
