// ============================================================================
// jv_bw_mon_pkg.sv : Shared state of the bandwidth monitors
// ============================================================================

package jv_bw_mon_pkg;

  import jv_pkg::*;

  // ==========================================================================
  // Types and shared state
  // ==========================================================================
  localparam int unsigned N_SEGMENTS = 5;
  localparam int unsigned VISIT_KEYS = 1 << (DEST_W + TAG_W);
  localparam int unsigned N_NETWORKS = 2;
  localparam int unsigned NET_REQ    = 0;
  localparam int unsigned NET_RSP    = 1;
  localparam int unsigned MAX_REPORTED_ERRORS = 20;

  // One request's passage through a bank, in simulation time
  typedef struct packed {
    logic [NODE_W-1:0]     bank;
    logic [NET_ADDR_W-1:0] addr;
    op_e                   op;
    logic [63:0]           arrive;
    logic [63:0]           issue;
    logic [63:0]           first_out;
  } visit_t;

  // Two-state fields, so that the counters start at zero
  typedef struct packed {
    bit [63:0] cycles;
    bit [63:0] idle_free;
    bit [63:0] refused;
    bit [63:0] held;
    bit [63:0] outstanding_sum;
    bit [63:0] reads;
    bit [63:0] others;
    bit [31:0] open;
  } tile_stats_t;

  typedef struct packed {
    bit [63:0] samples;
    bit [63:0] sum;
    bit [31:0] peak;
    bit [31:0] peak_single;
  } occupancy_t;

  string segment_names[N_SEGMENTS + 1] = '{
      "NI and request network",
      "bank input queue",
      "bank service",
      "response network",
      "NI reorder wait",
      "round trip"
  };

  string part_names[2] = '{"reorder, behind older", "reorder, own delivery"};

  longint      period;
  int unsigned errors;
  int unsigned reads_open;
  visit_t      visits      [VISIT_KEYS][$];
  int unsigned samples     [N_SEGMENTS + 1][$];
  int unsigned reorder_parts[2][$];
  tile_stats_t tiles       [MAX_NODES];
  bit          tile_seen   [MAX_NODES];
  occupancy_t  bank_queue  [MAX_NODES];
  bit          bank_seen   [MAX_NODES];
  occupancy_t  router_vc   [N_NETWORKS][MAX_NODES][N_VC];
  bit          router_seen [N_NETWORKS][MAX_NODES];

  function automatic int unsigned visit_key(dest_t src, logic [TAG_W-1:0] tag);
    return int'({src, tag});
  endfunction

  function automatic void error(string msg);
    errors++;
    if (errors <= MAX_REPORTED_ERRORS) $display("bw: ERROR %s", msg);
  endfunction

  function automatic occupancy_t sampled(occupancy_t occ, int unsigned total,
                                         int unsigned single);
    occ.samples += 1;
    occ.sum += 64'(total);
    if (total > occ.peak) occ.peak = total;
    if (single > occ.peak_single) occ.peak_single = single;
    return occ;
  endfunction

  // ==========================================================================
  // Statistics
  // ==========================================================================
  function automatic real mean_of(int unsigned values[$]);
    longint total = 0;
    foreach (values[i]) total += longint'(values[i]);
    return (values.size() == 0) ? 0.0 : real'(total) / real'(values.size());
  endfunction

  function automatic int unsigned percentile_of(int unsigned values[$], int unsigned pct);
    int unsigned sorted[$];
    int unsigned rank;
    if (values.size() == 0) return 0;
    sorted = values;
    sorted.sort();
    rank = (sorted.size() * pct + 99) / 100;
    return sorted[(rank == 0) ? 0 : rank - 1];
  endfunction

  function automatic real occupancy_mean(occupancy_t occ);
    return (occ.samples == 0) ? 0.0 : real'(occ.sum) / real'(occ.samples);
  endfunction

  // ==========================================================================
  // Report
  // ==========================================================================
  // Prints the breakdown and returns the number of monitor errors, counting
  // open reads and bank visits nobody claimed as errors
  function automatic int unsigned report(int unsigned cols, int unsigned rows,
                                         logic [63:0] tile_mask);
    int unsigned nodes;
    int unsigned stale;
    string       network_names[N_NETWORKS] = '{"request", "response"};
    nodes = cols * rows;

    // Completeness
    if (samples[N_SEGMENTS].size() == 0) error("no shared-memory read was matched");
    for (int t = 0; t < int'(nodes); t++) begin
      if (tile_mask[t] && !tile_seen[t]) error($sformatf("no monitor on the NI of tile %0d", t));
      if (tiles[t].open != 0) begin
        error($sformatf("tile %0d: %0d VLSU requests never completed", t, tiles[t].open));
      end
    end
    stale = 0;
    for (int key = 0; key < int'(VISIT_KEYS); key++) begin
      dest_t src;
      src = dest_t'(key >> TAG_W);
      if (src.ep == EP_TILE) stale += visits[key].size();
    end
    if (stale != 0) error($sformatf("%0d bank responses to tiles never reached their NI", stale));

    // Segments
    $display("bw: %0d shared-memory reads matched, period %0d", samples[N_SEGMENTS].size(),
             period);
    $display("bw: %-24s %8s %8s %8s", "segment", "mean", "p95", "max");
    for (int s = 0; s <= int'(N_SEGMENTS); s++) begin
      $display("bw: %-24s %8.1f %8.0f %8.0f", segment_names[s], mean_of(samples[s]),
               real'(percentile_of(samples[s], 95)), real'(percentile_of(samples[s], 100)));
    end
    for (int part = 0; part < 2; part++) begin
      $display("bw: %-24s %8.1f %8.0f %8.0f", part_names[part], mean_of(reorder_parts[part]),
               real'(percentile_of(reorder_parts[part], 95)),
               real'(percentile_of(reorder_parts[part], 100)));
    end

    // Issue side
    $display("bw: %-6s %8s %8s %8s %8s %8s %8s %8s", "tile", "window", "reads", "others",
             "in use", "no req", "refused", "rsp held");
    for (int t = 0; t < int'(nodes); t++) begin
      if (!tile_seen[t] || tiles[t].cycles == 0) continue;
      $display("bw: %-6d %8.0f %8.0f %8.0f %8.1f %8.0f %8.0f %8.0f", t, real'(tiles[t].cycles),
               real'(tiles[t].reads), real'(tiles[t].others),
               real'(tiles[t].outstanding_sum) / real'(tiles[t].cycles),
               real'(tiles[t].idle_free), real'(tiles[t].refused), real'(tiles[t].held));
    end

    // Bank input queues
    $display("bw: %-6s %8s %8s", "bank", "mean", "peak");
    for (int b = 0; b < int'(nodes); b++) begin
      if (!bank_seen[b]) continue;
      $display("bw: %-6d %8.2f %8.0f", b, occupancy_mean(bank_queue[b]),
               real'(bank_queue[b].peak));
    end

    // Router input VCs
    for (int n = 0; n < int'(N_NETWORKS); n++) begin
      $display("bw: %-8s %-6s %8s %8s %8s %8s %8s %8s", network_names[n], "router", "vc0 mean",
               "vc0 peak", "vc0 one", "vc1 mean", "vc1 peak", "vc1 one");
      for (int r = 0; r < int'(nodes); r++) begin
        if (!router_seen[n][r]) continue;
        $display("bw: %-8s %-6d %8.2f %8.0f %8.0f %8.2f %8.0f %8.0f", network_names[n], r,
                 occupancy_mean(router_vc[n][r][0]), real'(router_vc[n][r][0].peak),
                 real'(router_vc[n][r][0].peak_single), occupancy_mean(router_vc[n][r][1]),
                 real'(router_vc[n][r][1].peak), real'(router_vc[n][r][1].peak_single));
      end
    end

    $display("bw: %0d monitor errors", errors);
    return errors;
  endfunction

endpackage
