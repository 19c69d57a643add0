// ============================================================================
// jv_vxlane_layout_pkg.sv : VRF lane layout to memory order conversion
// ============================================================================

package jv_vxlane_layout_pkg;

  import jv_vec_pkg::*;

  // ==========================================================================
  // Byte permutation
  // ==========================================================================
  // Lane byte that holds memory-order byte b of a register at width w (8 to
  // 64 bits). Element j = b / wb sits in lane j mod 4 at slot j / 4. Only
  // called with constant arguments, so it folds to wiring.
  function automatic int unsigned lane_byte(int unsigned b, ew_e w);
    int unsigned wb;
    int unsigned elem;
    wb   = 1 << int'(w);
    elem = b / wb;
    return (elem % N_LANES) * LANE_B + (elem / N_LANES) * wb + (b % wb);
  endfunction

  // ==========================================================================
  // Register conversion
  // ==========================================================================
  function automatic logic [VLEN-1:0] lane_to_mem(logic [VLEN-1:0] lane, ew_e w);
    logic [VLEN-1:0] mem;
    mem = '0;
    case (w)
      EW_8: begin
        for (int unsigned b = 0; b < VLENB; b++) begin
          mem[b*8+:8] = lane[lane_byte(b, EW_8)*8+:8];
        end
      end
      EW_16: begin
        for (int unsigned b = 0; b < VLENB; b++) begin
          mem[b*8+:8] = lane[lane_byte(b, EW_16)*8+:8];
        end
      end
      EW_32: begin
        for (int unsigned b = 0; b < VLENB; b++) begin
          mem[b*8+:8] = lane[lane_byte(b, EW_32)*8+:8];
        end
      end
      EW_64: begin
        for (int unsigned b = 0; b < VLENB; b++) begin
          mem[b*8+:8] = lane[lane_byte(b, EW_64)*8+:8];
        end
      end
      EW_1: begin
        for (int unsigned i = 0; i < VLEN; i++) begin
          mem[i] = lane[(i%N_LANES)*LANE_W+i/N_LANES];
        end
      end
      default: mem = lane;
    endcase
    return mem;
  endfunction

  function automatic logic [VLEN-1:0] mem_to_lane(logic [VLEN-1:0] mem, ew_e w);
    logic [VLEN-1:0] lane;
    lane = '0;
    case (w)
      EW_8: begin
        for (int unsigned b = 0; b < VLENB; b++) begin
          lane[lane_byte(b, EW_8)*8+:8] = mem[b*8+:8];
        end
      end
      EW_16: begin
        for (int unsigned b = 0; b < VLENB; b++) begin
          lane[lane_byte(b, EW_16)*8+:8] = mem[b*8+:8];
        end
      end
      EW_32: begin
        for (int unsigned b = 0; b < VLENB; b++) begin
          lane[lane_byte(b, EW_32)*8+:8] = mem[b*8+:8];
        end
      end
      EW_64: begin
        for (int unsigned b = 0; b < VLENB; b++) begin
          lane[lane_byte(b, EW_64)*8+:8] = mem[b*8+:8];
        end
      end
      EW_1: begin
        for (int unsigned i = 0; i < VLEN; i++) begin
          lane[(i%N_LANES)*LANE_W+i/N_LANES] = mem[i];
        end
      end
      default: lane = mem;
    endcase
    return lane;
  endfunction

  // Byte enables follow their bytes. A mask-layout write is always whole.
  function automatic logic [VLENB-1:0] be_to_lane(logic [VLENB-1:0] be, ew_e w);
    logic [VLENB-1:0] lane;
    lane = '1;
    case (w)
      EW_8: begin
        for (int unsigned b = 0; b < VLENB; b++) begin
          lane[lane_byte(b, EW_8)] = be[b];
        end
      end
      EW_16: begin
        for (int unsigned b = 0; b < VLENB; b++) begin
          lane[lane_byte(b, EW_16)] = be[b];
        end
      end
      EW_32: begin
        for (int unsigned b = 0; b < VLENB; b++) begin
          lane[lane_byte(b, EW_32)] = be[b];
        end
      end
      EW_64: begin
        for (int unsigned b = 0; b < VLENB; b++) begin
          lane[lane_byte(b, EW_64)] = be[b];
        end
      end
      default: lane = '1;
    endcase
    return lane;
  endfunction

endpackage
