// ============================================================================
// jv_vrf_if.sv : External read and write port into the VRF
// ============================================================================

interface jv_vrf_if #(
    parameter int unsigned DATA_W = jv_vec_pkg::VLEN
);

  localparam int unsigned BE_W = DATA_W / 8;

  // Read. Every read port returns the data in the cycle after rd_en and
  // rd_reg, from a register in the lane. Data is in lane
  // order: bits 64 l + 63 to 64 l hold the word of lane l.
  logic                            rd_en;
  logic [jv_vec_pkg::VREG_W-1:0]   rd_reg;
  logic [DATA_W-1:0]               rd_data;

  // Write, taken at the clock edge, byte enables in lane order
  logic                            wr_en;
  logic [jv_vec_pkg::VREG_W-1:0]   wr_reg;
  logic [DATA_W-1:0]               wr_data;
  logic [BE_W-1:0]                 wr_be;

  modport user(output rd_en, output rd_reg, input rd_data,
               output wr_en, output wr_reg, output wr_data, output wr_be);

  modport vrf(input rd_en, input rd_reg, output rd_data,
              input wr_en, input wr_reg, input wr_data, input wr_be);

  modport mon(input rd_en, input rd_reg, input rd_data,
              input wr_en, input wr_reg, input wr_data, input wr_be);

endinterface
