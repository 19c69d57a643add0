// ============================================================================
// jv_sync.sv : Synchronization unit, barriers and mailboxes
// ============================================================================

module jv_sync
  import jv_pkg::*;
  import jv_sync_pkg::*;
#(
    parameter  int unsigned MESH_COLS = 4,
    parameter  int unsigned MESH_ROWS = 4,
    localparam int unsigned N_TILES   = MESH_COLS * MESH_ROWS
) (
    input logic clk_i,
    input logic rst_ni,

    // Mesh endpoint
    jv_link_if.rx req_in,
    jv_link_if.tx rsp_out,

    // Partition controller sideband
    jv_sync_ctrl_if.sync ctrl,

    // Host mailbox registers
    jv_reg_if.sub host_reg,

    // Interrupts
    output logic [N_TILES-1:0] irq_ext_o,
    output logic               ring_irq_o
);

  localparam int unsigned N_PART = n_partitions(N_TILES);

  // ==========================================================================
  // Request intake
  // ==========================================================================
  logic     tile_valid;
  tile_op_t tile_op;

  jv_sync_rx u_rx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_in    (req_in),
      .op_valid_o(tile_valid),
      .op_o      (tile_op)
  );

  // ==========================================================================
  // Host registers
  // ==========================================================================
  logic                   host_valid;
  logic                   host_take;
  host_op_t               host_op;
  logic                   host_done;
  logic                   host_err;
  logic     [ WORD_W-1:0] host_data;
  logic     [N_TILES-1:0] bell_clear;
  logic     [N_TILES-1:0] ring;
  logic     [N_TILES-1:0] tile_bell;

  jv_sync_host #(
      .N_TILES(N_TILES),
      .N_PART (N_PART)
  ) u_host (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_bus     (host_reg),
      .op_valid_o  (host_valid),
      .op_take_i   (host_take),
      .op_o        (host_op),
      .done_i      (host_done),
      .err_i       (host_err),
      .data_i      (host_data),
      .bell_clear_i(bell_clear),
      .ring_i      (ring),
      .tile_bell_o (tile_bell),
      .ring_irq_o  (ring_irq_o)
  );

  // ==========================================================================
  // Barriers, mailboxes and pending table
  // ==========================================================================
  logic   [N_TILES-1:0] ready;
  entry_t [N_TILES-1:0] entry;
  logic   [N_TILES-1:0] sent;

  jv_sync_exec #(
      .N_TILES(N_TILES),
      .N_PART (N_PART)
  ) u_exec (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tile_valid_i(tile_valid),
      .tile_op_i   (tile_op),
      .host_valid_i(host_valid),
      .host_take_o (host_take),
      .host_op_i   (host_op),
      .host_done_o (host_done),
      .host_err_o  (host_err),
      .host_data_o (host_data),
      .ctrl        (ctrl),
      .tile_bell_i (tile_bell),
      .bell_clear_o(bell_clear),
      .ring_o      (ring),
      .ready_o     (ready),
      .entry_o     (entry),
      .sent_i      (sent)
  );

  // ==========================================================================
  // Responses
  // ==========================================================================
  jv_sync_tx #(
      .N_TILES(N_TILES)
  ) u_tx (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ready_i(ready),
      .entry_i(entry),
      .sent_o (sent),
      .rsp_out(rsp_out)
  );

  // ==========================================================================
  // Tile interrupts
  // ==========================================================================
  logic [N_TILES-1:0] irq_ext_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_ext_q <= '0;
    end else begin
      irq_ext_q <= tile_bell;
    end
  end

  assign irq_ext_o = irq_ext_q;

endmodule
