// ============================================================================
// jv_pmp_check.sv : PMP check of one byte range
// ============================================================================

module jv_pmp_check #(
    parameter int unsigned N_ENTRIES = 8
) (
    input  logic [N_ENTRIES-1:0][7:0]  cfg_i,
    input  logic [N_ENTRIES-1:0][53:0] addr_i,
    // Effective privilege of the access is M
    input  logic                       priv_m_i,
    // First and last byte of the access
    input  logic [63:0]                lo_i,
    input  logic [63:0]                hi_i,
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

  // Region bounds are clamped to 33 bits, because an access that passes
  // the range test lies below 4 GiB.
  localparam int unsigned BW = 33;

  function automatic logic [BW-1:0] clamp(logic [56:0] value);
    return (value[56:32] != '0) ? {1'b1, 32'd0} : {1'b0, value[31:0]};
  endfunction

  // ==========================================================================
  // Range sanity
  // ==========================================================================
  logic range_ok;

  assign range_ok = (lo_i[63:32] == '0) && (hi_i[63:32] == '0) && (hi_i[31:0] >= lo_i[31:0]);

  // ==========================================================================
  // Entry bounds and matches
  // ==========================================================================
  logic [N_ENTRIES-1:0][BW-1:0] base;
  logic [N_ENTRIES-1:0][BW-1:0] top;
  logic [N_ENTRIES-1:0]         active;
  logic [N_ENTRIES-1:0]         lo_in;
  logic [N_ENTRIES-1:0]         hi_in;
  logic [N_ENTRIES-1:0]         overlap;
  logic [N_ENTRIES-1:0]         perm_ok;
  logic [BW-1:0]                lo;
  logic [BW-1:0]                hi;

  assign lo = {1'b0, lo_i[31:0]};
  assign hi = {1'b0, hi_i[31:0]};

  always_comb begin
    for (int i = 0; i < N_ENTRIES; i++) begin
      logic [54:0] ones;
      logic [56:0] base_full;
      logic [56:0] top_full;
      ones      = ({1'b0, addr_i[i]} ^ ({1'b0, addr_i[i]} + 55'd1)) >> 1;
      base_full = '0;
      top_full  = '0;
      unique case (cfg_i[i][4:3])
        A_TOR: begin
          base_full = (i == 0) ? 57'd0 : {1'b0, addr_i[(i == 0) ? 0 : i-1], 2'b00};
          top_full  = {1'b0, addr_i[i], 2'b00};
        end
        A_NA4: begin
          base_full = {1'b0, addr_i[i], 2'b00};
          top_full  = {1'b0, addr_i[i], 2'b00} + 57'd4;
        end
        A_NAPOT: begin
          base_full = {1'b0, addr_i[i] & ~ones[53:0], 2'b00};
          top_full  = {({1'b0, addr_i[i]} | ones) + 55'd1, 2'b00};
        end
        default: begin
          base_full = '0;
          top_full  = '0;
        end
      endcase
      base[i]    = clamp(base_full);
      top[i]     = clamp(top_full);
      active[i]  = (cfg_i[i][4:3] != A_OFF) && (base[i] < top[i]);
      lo_in[i]   = active[i] && (lo >= base[i]) && (lo < top[i]);
      hi_in[i]   = active[i] && (hi >= base[i]) && (hi < top[i]);
      overlap[i] = active[i] && (base[i] <= hi) && (top[i] > lo);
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
      if (overlap[i]) begin
        ok_o = lo_in[i] && hi_in[i] && perm_ok[i];
      end
    end
    ok_o = ok_o && range_ok;
  end

endmodule
