// ============================================================================
// jv_core_vrange.sv : Unit-stride vector range check, M stage
// ============================================================================

module jv_core_vrange
  import jv_pkg::*;
  import jv_core_pkg::*;
#(
    parameter int unsigned N_PMP = 8
) (
    // Only the window fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  part_cfg_t              cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [N_PMP-1:0][7:0]  pmp_cfg_i,
    input  logic [N_PMP-1:0][53:0] pmp_addr_i,
    input  logic                   priv_m_i,
    input  logic [63:0]            lo_i,
    input  logic [63:0]            hi_i,
    input  logic                   store_i,
    input  logic [1:0]             eew_i,
    output logic                   ok_o
);

  // ==========================================================================
  // Windows of both ends
  // ==========================================================================
  logic [27:0] shared_limit;
  logic [30:0] dram_limit;

  always_comb begin
    shared_limit = '1;
    for (int b = 0; b < 5; b++) begin
      if (cfg_i.bank_log2 == 3'(b)) begin
        shared_limit = ~((28'd1 << (17 + b)) - 28'd1);
      end
    end
    if (cfg_i.dram_log2 >= 5'd31) begin
      dram_limit = '0;
    end else begin
      dram_limit = ~((31'd1 << cfg_i.dram_log2) - 31'd1);
    end
  end

  function automatic region_e window_of(logic [31:0] addr);
    if (addr[31:16] == TCM_BASE[31:16]) return RGN_TCM;
    if (cfg_i.valid && addr[31:28] == SMEM_BASE[31:28] && cfg_i.bank_log2 <= 3'd4 &&
        (addr[27:0] & shared_limit) == '0) begin
      return RGN_SHARED;
    end
    if (cfg_i.valid && cfg_i.dram_en && addr[31] && (addr[30:0] & dram_limit) == '0) begin
      return RGN_DRAM;
    end
    return RGN_NONE;
  endfunction

  region_e lo_window;
  region_e hi_window;
  logic    window_ok;
  logic    shape_ok;
  logic    aligned;

  assign lo_window = window_of(lo_i[31:0]);
  assign hi_window = window_of(hi_i[31:0]);
  assign window_ok = (lo_window != RGN_NONE) && (lo_window == hi_window);

  always_comb begin
    unique case (eew_i)
      2'd0:    aligned = 1'b1;
      2'd1:    aligned = !lo_i[0];
      2'd2:    aligned = lo_i[1:0] == 2'd0;
      default: aligned = lo_i[2:0] == 3'd0;
    endcase
  end

  // No wrap and nothing above 4 GiB
  assign shape_ok = (hi_i >= lo_i) && (hi_i[63:32] == '0);

  // ==========================================================================
  // PMP over the whole range
  // ==========================================================================
  // Bounds are compared in four-byte granules. A range passes when the
  // lowest-numbered entry that overlaps it holds both ends, so no lower entry
  // can cover a part of it.
  localparam int unsigned AW = 54;
  localparam int unsigned GW = 30;

  localparam logic [1:0] A_OFF   = 2'd0;
  localparam logic [1:0] A_TOR   = 2'd1;
  localparam logic [1:0] A_NAPOT = 2'd3;

  logic [GW-1:0] granule_lo;
  logic [GW-1:0] granule_hi;

  assign granule_lo = lo_i[31:2];
  assign granule_hi = hi_i[31:2];

  // Entry bounds as granule indices, first and last inclusive, clipped to 4 GiB
  logic [N_PMP-1:0][GW:0] first;
  logic [N_PMP-1:0][GW:0] last;
  logic [N_PMP-1:0]       empty;
  logic [N_PMP-1:0]       touches;
  logic [N_PMP-1:0]       holds;
  logic [N_PMP-1:0]       perm_ok;

  function automatic logic [GW:0] clip(logic [AW-1:0] value);
    return (value[AW-1:GW] != '0) ? {1'b1, {GW{1'b0}}} : {1'b0, value[GW-1:0]};
  endfunction

  always_comb begin
    for (int i = 0; i < N_PMP; i++) begin
      logic [AW-1:0] size_mask;
      logic [AW-1:0] base;
      size_mask = pmp_addr_i[i] ^ (pmp_addr_i[i] + AW'(1));
      base      = '0;
      first[i]  = '0;
      last[i]   = '0;
      empty[i]  = 1'b1;
      unique case (pmp_cfg_i[i][4:3])
        A_TOR: begin
          base     = (i == 0) ? '0 : pmp_addr_i[(i == 0) ? 0 : i-1];
          first[i] = clip(base);
          last[i]  = clip(pmp_addr_i[i]) - (GW + 1)'(1);
          empty[i] = (base >= pmp_addr_i[i]) || (base[AW-1:GW] != '0);
        end
        A_NAPOT: begin
          first[i] = clip(pmp_addr_i[i] & ~size_mask);
          last[i]  = clip(pmp_addr_i[i] | size_mask);
          empty[i] = (first[i][GW] == 1'b1);
          if (last[i][GW]) begin
            last[i] = {1'b0, {GW{1'b1}}};
          end
        end
        A_OFF: empty[i] = 1'b1;
        default: begin
          first[i] = clip(pmp_addr_i[i]);
          last[i]  = clip(pmp_addr_i[i]);
          empty[i] = first[i][GW];
        end
      endcase
      touches[i] = !empty[i] && ({1'b0, granule_lo} <= last[i]) &&
                   ({1'b0, granule_hi} >= first[i]);
      holds[i]   = !empty[i] && ({1'b0, granule_lo} >= first[i]) &&
                   ({1'b0, granule_hi} <= last[i]);
      perm_ok[i] = (priv_m_i && !pmp_cfg_i[i][7]) ||
                   ((store_i || pmp_cfg_i[i][0]) && (!store_i || pmp_cfg_i[i][1]));
    end
  end

  logic pmp_ok;

  always_comb begin
    pmp_ok = priv_m_i;
    for (int i = N_PMP - 1; i >= 0; i--) begin
      if (touches[i]) begin
        pmp_ok = holds[i] && perm_ok[i];
      end
    end
  end

  assign ok_o = shape_ok && aligned && window_ok && pmp_ok;

endmodule
