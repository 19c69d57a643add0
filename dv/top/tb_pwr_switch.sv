// ============================================================================
// tb_pwr_switch.sv : Tile power switch answering after a random delay
// ============================================================================

module tb_pwr_switch #(
    parameter int unsigned N_TILES = 16
) (
    input  logic               clk,
    input  logic               rst_ni,
    input  logic [N_TILES-1:0] req,
    output logic [N_TILES-1:0] ack
);

  logic [N_TILES-1:0] never_ack;
  int unsigned        lat_max;
  int unsigned        wait_cycles[N_TILES];

  initial begin
    logic [63:0] mask;
    if (!$value$plusargs("pwr_noack=%h", mask)) mask = '0;
    never_ack = N_TILES'(mask);
    if (!$value$plusargs("pwr_lat_max=%d", lat_max)) lat_max = 20;
    ack = '0;
    foreach (wait_cycles[t]) wait_cycles[t] = 0;
  end

  // A tile that never answers keeps its old acknowledge
  function automatic void set_never_ack(int tile, bit value);
    never_ack[tile] = value;
  endfunction

  always @(posedge clk) begin
    for (int t = 0; t < N_TILES; t++) begin
      if (req[t] == ack[t] || never_ack[t]) begin
        wait_cycles[t] = 1 + $urandom_range(lat_max - 1);
      end else if (wait_cycles[t] > 1) begin
        wait_cycles[t]--;
      end else begin
        ack[t] <= req[t];
      end
    end
  end

endmodule
