// ============================================================================
// jv_ref_pkg.sv : Transaction-level reference model of the array
// ============================================================================

// The hook feeds the model from the requester ports, the bank links, the
// AXI4-Lite port and the partition controller's outputs. Partition and sync
// state are predicted from the host's register writes and the tiles'
// requests. The controller's outputs are compared with the prediction and
// only time its application. Unwritten shared-memory and DRAM bytes are
// unknown and never compared.

package jv_ref_pkg;

  import jv_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int unsigned PORT_ICACHE = 0;
  localparam int unsigned PORT_LSU    = 1;
  localparam int unsigned PORT_VLSU   = 2;
  localparam int unsigned DMA_ORDER_CHANNELS = 4;
  localparam int unsigned N_PORTS     = 3;

  typedef enum int {
    DEST_LOCAL_ERR,
    DEST_BANK,
    DEST_DRAM,
    DEST_SYNC
  } target_e;

  typedef logic [WORD_BYTES*8-1:0] word_t;
  typedef logic [WORD_BYTES-1:0]   wmask_t;

  function automatic string port_name(int port);
    case (port)
      PORT_ICACHE: return "icache";
      PORT_LSU:    return "lsu";
      default:     return "vlsu";
    endcase
  endfunction

  // Bytes covered by an access of the given size inside its 64-byte word
  function automatic wmask_t access_mask(logic [5:0] offset, size_e size);
    int unsigned bytes;
    wmask_t      mask;
    bytes = 1 << int'(size);
    mask  = '0;
    if (bytes >= 64) begin
      return '1;
    end
    for (int i = 0; i < int'(bytes); i++) begin
      mask[(int'(offset) & ~(int'(bytes) - 1)) + i] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [63:0] sign_extend(logic [63:0] value, int unsigned bytes);
    if (bytes == 4) begin
      return {{32{value[31]}}, value[31:0]};
    end
    return value;
  endfunction

  // Atomic operation on one 4- or 8-byte value
  function automatic logic [63:0] amo_result(op_e op, logic [63:0] old_value,
                                             logic [63:0] operand, int unsigned bytes);
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] r;
    a = sign_extend(old_value, bytes);
    b = sign_extend(operand, bytes);
    case (op)
      OP_AMOSWAP: r = b;
      OP_AMOADD:  r = a + b;
      OP_AMOXOR:  r = a ^ b;
      OP_AMOAND:  r = a & b;
      OP_AMOOR:   r = a | b;
      OP_AMOMIN:  r = ($signed(a) < $signed(b)) ? a : b;
      OP_AMOMAX:  r = ($signed(a) > $signed(b)) ? a : b;
      OP_AMOMINU: r = (bytes == 4) ? ((a[31:0] < b[31:0]) ? a : b) : ((a < b) ? a : b);
      OP_AMOMAXU: r = (bytes == 4) ? ((a[31:0] > b[31:0]) ? a : b) : ((a > b) ? a : b);
      default:    r = b;
    endcase
    if (bytes == 4) begin
      r[63:32] = '0;
    end
    return r;
  endfunction

  // ==========================================================================
  // Partition registers and commit results
  // ==========================================================================
  localparam logic [15:0] PREG_END            = 16'h3000;
  localparam int unsigned TCFG_HALT           = 4;
  localparam int unsigned TCFG_RESET          = 8;
  localparam int unsigned DRAIN_TIMEOUT_RESET = 4096;
  localparam int unsigned PWR_TIMEOUT_RESET   = 1024;
  localparam int unsigned N_RESULTS           = 7;

  // Synchronization region offsets and host mailbox registers
  localparam logic [15:0] SYNC_BARRIER     = 16'h1000;
  localparam logic [15:0] SYNC_MBOX        = 16'h2000;
  localparam logic [15:0] SYNC_STRIDE      = 16'h0040;
  localparam logic [15:0] SYNC_MBOX_STATUS = 16'h0008;
  localparam logic [15:0] SYNC_DOORBELL    = 16'h3000;
  localparam int unsigned N_BARRIERS       = 4;
  localparam int unsigned N_MBOXES         = 4;
  localparam int unsigned MBOX_DEPTH       = 8;
  localparam logic [15:0] HMB_TX_HI        = 16'h4000;
  localparam logic [15:0] HMB_RX_HI        = 16'h4004;
  localparam logic [15:0] HMB_DATA         = 16'h4100;
  localparam logic [15:0] HMB_END          = 16'h5000;
  localparam int          HOST_SENDER      = 99;

  // Cycles a barrier answer may take from the unit to the tile
  localparam longint unsigned SWITCH_WINDOW  = 100;

  // ==========================================================================
  // One partition table, active or shadow
  // ==========================================================================
  class jv_ref_table;
    part_cfg_t            part     [MAX_PARTITIONS];
    logic [MAX_NODES-1:0] members  [MAX_PARTITIONS];
    logic [1:0]           pwr      [MAX_NODES];
    logic                 halt     [MAX_NODES];
    logic                 reset_req[MAX_NODES];

    function jv_ref_table copy();
      jv_ref_table c;
      c = new();
      c.part      = part;
      c.members   = members;
      c.pwr       = pwr;
      c.halt      = halt;
      c.reset_req = reset_req;
      return c;
    endfunction

    function void reset(int unsigned n_nodes, int unsigned n_parts);
      for (int p = 0; p < MAX_PARTITIONS; p++) begin
        part[p]      = '0;
        part[p].part = PART_W'(p);
        members[p]   = '0;
      end
      part[0].valid     = 1'b1;
      part[0].bank_log2 = 3'($clog2(n_nodes));
      // Entries beyond the node count read 0, as PART_BANKS0/1 reset
      for (int b = 0; b < int'(n_nodes); b++) begin
        part[0].bank_list[b] = BANK_W'(b);
      end
      part[0].dram_en   = 1'b1;
      part[0].dram_base = RESET_DRAM_BASE;
      part[0].dram_log2 = RESET_DRAM_LOG2;
      members[0]        = MAX_NODES'((64'd1 << n_nodes) - 1);
      for (int t = 0; t < MAX_NODES; t++) begin
        pwr[t]       = PWR_ON;
        halt[t]      = 1'b0;
        reset_req[t] = 1'b0;
      end
    endfunction

    // Partition of a tile, or -1 outside every partition; -2 when in two
    function int part_of(int tile, int unsigned n_parts);
      int found;
      found = -1;
      for (int p = 0; p < int'(n_parts); p++) begin
        if (members[p][tile]) begin
          found = (found == -1) ? p : -2;
        end
      end
      return found;
    endfunction

    // Bank set in interleave order, compared entry by entry
    function bit same_banks(jv_ref_table other, int p);
      if (part[p].bank_log2 != other.part[p].bank_log2) return 0;
      for (int i = 0; i < (1 << part[p].bank_log2) && i < MAX_NODES; i++) begin
        if (part[p].bank_list[i] != other.part[p].bank_list[i]) return 0;
      end
      return 1;
    endfunction

    function bit same_dram(jv_ref_table other, int p);
      return part[p].dram_en == other.part[p].dram_en
          && part[p].dram_base == other.part[p].dram_base
          && part[p].dram_log2 == other.part[p].dram_log2;
    endfunction

    // Configuration a member tile receives
    function part_cfg_t tile_entry(int tile, int unsigned n_parts);
      int p;
      part_cfg_t cfg;
      p = part_of(tile, n_parts);
      if (p < 0 || !part[p].valid) begin
        cfg = '0;
        return cfg;
      end
      cfg = part[p];
      cfg.part = PART_W'(p);
      return cfg;
    endfunction

    // Owner of a bank: -1 when no valid partition lists it
    function int bank_owner(int bank, int unsigned n_parts);
      for (int p = 0; p < int'(n_parts); p++) begin
        if (part[p].valid) begin
          for (int i = 0; i < (1 << part[p].bank_log2) && i < MAX_NODES; i++) begin
            if (int'(part[p].bank_list[i]) == bank) return p;
          end
        end
      end
      return -1;
    endfunction

    function bit sync_member(int tile, int unsigned n_parts);
      int p;
      p = part_of(tile, n_parts);
      return p >= 0 && part[p].valid && pwr[tile] == PWR_ON;
    endfunction
  endclass

  typedef enum int {
    SYNC_BAD,
    SYNC_BAR,
    SYNC_DATA,
    SYNC_STATUS,
    SYNC_BELL
  } sync_kind_e;

  // ==========================================================================
  // Expected response
  // ==========================================================================
  class jv_ref_rsp;
    status_e    status;
    int         flits;
    logic [1:0] beat;
    logic       beat_checked;
    int         chunk;
    word_t      data;
    wmask_t     compare;
    string      what;

    function string show();
      return $sformatf("%s status=%0d flits=%0d", what, status, flits);
    endfunction
  endclass

  typedef class jv_ref_txn;

  // ==========================================================================
  // DMA transfer as seen by the DRAM order checks
  // ==========================================================================
  // Words are 64-byte AXI words. A tile request counts as later than the
  // transfer when its requester took it after the START write was answered,
  // because it then reaches the system port after the transfer's acceptance.
  class jv_ref_dma_xfer;
    int unsigned     serial;
    bit              to_dram;
    longint          first_word;
    int unsigned     words;
    longint unsigned start;
    bit              error;
    int              version_at_start[longint];
    word_t           data[longint];
    logic [1:0]      halves[longint];
    word_t           late_data[longint][$];
    wmask_t          late_mask[longint][$];
    jv_ref_txn       deferred[$];

    function bit covers(longint word);
      return word >= first_word && word < first_word + longint'(words);
    endfunction

    function void add_late(longint word, word_t wdata, wmask_t wmask);
      late_data[word].push_back(wdata);
      late_mask[word].push_back(wmask);
    endfunction
  endclass

  // ==========================================================================
  // Requester transaction
  // ==========================================================================
  class jv_ref_txn;
    int unsigned          id;
    int                   tile;
    int                   port;
    op_e                  op;
    size_e                size;
    logic [PADDR_W-1:0]   addr;
    word_t                wdata;
    wmask_t               wmask;
    target_e              target;
    int                   dst_node;
    logic [NET_ADDR_W-1:0] net_addr;
    logic [PART_W-1:0]    part;
    logic                 arrived;
    jv_ref_rsp            rsp;
    int                   dram_version;
    int                   beats_seen;
    time                  stamp;
    sync_kind_e           sync_kind;
    int                   sync_index;
    int                   sync_part_at;
    int unsigned          sync_gen;
    bit                   sync_err;
    bit                   drain_seen;
    longint unsigned      issue_cycle;
    jv_ref_dma_xfer       after_xfer[$];

    function string show();
      return $sformatf("#%0d tile %0d %s op=%s size=%0d addr=%08h", id, tile,
                       port_name(port), op.name(), 1 << int'(size), addr);
    endfunction
  endclass

  // ==========================================================================
  // Network packets
  // ==========================================================================
  class jv_ref_req_pkt;
    req_head_t   head;
    logic        vc;
    dest_t       dst;
    req_pl_t     flits[$];
  endclass

  class jv_ref_rsp_pkt;
    dest_t       dst;
    rsp_pl_t     flits[$];
  endclass

  // ==========================================================================
  // Model
  // ==========================================================================
  class jv_ref_model;

    local static jv_ref_model inst;

    int unsigned mesh_cols;
    int unsigned mesh_rows;
    int unsigned n_nodes;

    // Shared memory, per bank node, keyed by row
    word_t       mem_data[MAX_NODES][int];
    wmask_t      mem_known[MAX_NODES][int];

    // Bank reservations per bank and tile
    logic        resv_valid[MAX_NODES][MAX_NODES];
    int          resv_row[MAX_NODES][MAX_NODES];

    // Bank owners
    logic              bank_owned[MAX_NODES];
    logic [PART_W-1:0] bank_owner[MAX_NODES];

    // Tile configuration in use
    part_cfg_t   tile_cfg[MAX_NODES];

    // DRAM image, per 64-byte word, with every value the word has held
    word_t       dram_hist_data[longint][$];
    wmask_t      dram_hist_known[longint][$];
    longint      err_lo[$];
    longint      err_hi[$];
    bit          err_once[$];
    bit          err_spent[$];

    // Outstanding requests per requester and per tile in acceptance order
    jv_ref_txn   port_q[MAX_NODES][N_PORTS][$];
    jv_ref_txn   net_q[MAX_NODES][$];

    // Predictions waiting for their bank response, keyed by destination and tag
    jv_ref_rsp   expect_rsp[int];
    int          expect_bank[int];
    jv_ref_txn   pending_link[int];


    // Partition state predicted from the host's register writes
    jv_ref_table          active;
    jv_ref_table          shadow;
    jv_ref_table          pending;
    int unsigned          n_parts;
    bit                   busy;
    epoch_t               epoch;
    epoch_t               next_epoch;
    part_result_e              last_result;
    part_result_e              outcomes[$];
    bit                   outcome_running[$];
    int                   forced_result;
    logic [31:0]          drain_timeout;
    logic [31:0]          pwr_timeout;
    logic                 reset_bit_known[MAX_NODES];
    epoch_t               tile_ack[MAX_NODES];
    epoch_t               bank_ack[MAX_NODES];
    logic [MAX_NODES-1:0] affected;
    logic [MAX_NODES-1:0] cfg_due;
    logic [MAX_NODES-1:0] cfg_got;
    logic [MAX_NODES-1:0] bank_due;
    logic [MAX_NODES-1:0] bank_got;
    logic [MAX_NODES-1:0] reset_due;
    logic [MAX_NODES-1:0] clock_off;
    bit                   epoch_got;
    bit                   sync_got;
    bit                   sys_got;
    int unsigned          n_results[N_RESULTS];
    int unsigned          n_part_writes;
    int unsigned          n_part_reads;
    int unsigned          n_cfg_checked;

    // Host writes accepted and not yet answered
    logic [15:0]          host_addr[$];
    logic [31:0]          host_data[$];
    logic [3:0]           host_strb[$];
    bit                   host_busy[$];
    // Commits ended when each host read in flight was taken
    int unsigned          read_ends[$];
    int unsigned          n_ended;
    int unsigned          n_commits;
    logic [MAX_NODES-1:0] quiesce_seen;
    logic [MAX_NODES-1:0] quiesce_level;
    logic [MAX_NODES-1:0] tile_in_reset;

    // Synchronization unit state as the unit holds it
    logic [MAX_NODES-1:0] sync_valid;
    logic [MAX_NODES-1:0] prev_valid;
    int                   sync_part[MAX_NODES];
    int                   prev_part[MAX_NODES];
    logic                 draining[MAX_NODES];
    longint unsigned      drain_end[MAX_NODES];
    longint unsigned      switch_time;
    int unsigned          bar_gen[MAX_PARTITIONS][N_BARRIERS];
    logic [63:0]          mbox_word[MAX_PARTITIONS*N_MBOXES][$];
    int                   mbox_sender[MAX_PARTITIONS*N_MBOXES][$];
    bit                   mbox_acked[MAX_PARTITIONS*N_MBOXES][$];
    int                   mbox_rx_flight[MAX_PARTITIONS*N_MBOXES];
    logic [31:0]          host_tx_hi;
    logic [31:0]          host_rx_hi;
    int unsigned          n_sync_req;
    int unsigned          n_sync_retry;
    int unsigned          n_sync_err;
    int unsigned          n_mbox_words;
    int unsigned          n_host_mbox;
    int unsigned          n_barriers;
    int unsigned          n_generations;
    longint unsigned      now_cycle;

    int unsigned next_id;
    int unsigned errors;
    int unsigned n_tile_req;
    int unsigned n_tile_rsp;
    int unsigned n_bank_req;
    int unsigned n_bank_rsp;
    int unsigned n_local_err;
    int unsigned n_dram;
    int unsigned n_dram_data_checks;
    int unsigned n_sc_ok;
    int unsigned n_sc_fail;
    int unsigned n_owner_err;
    int unsigned n_foreign;
    int unsigned n_order_reads;
    int unsigned n_order_words;
    int unsigned n_order_late;
    jv_ref_dma_xfer dma_xfer[DMA_ORDER_CHANNELS];
    int unsigned    dma_serial;

    static function jv_ref_model get();
      if (inst == null) begin
        inst = new();
      end
      return inst;
    endfunction

    function new();
      configure(MAX_COLS, MAX_ROWS);
    endfunction

    // ------------------------------------------------------------------------
    // Configuration and reset
    // ------------------------------------------------------------------------
    function void configure(int unsigned cols, int unsigned rows);
      mesh_cols = cols;
      mesh_rows = rows;
      n_nodes   = cols * rows;
      array_reset();
    endfunction

    function part_cfg_t reset_cfg();
      part_cfg_t cfg;
      cfg           = '0;
      cfg.valid     = 1'b1;
      cfg.part      = '0;
      cfg.bank_log2 = 3'($clog2(n_nodes));
      for (int b = 0; b < int'(n_nodes); b++) begin
        cfg.bank_list[b] = BANK_W'(b);
      end
      cfg.dram_en   = 1'b1;
      cfg.dram_base = RESET_DRAM_BASE;
      cfg.dram_log2 = RESET_DRAM_LOG2;
      return cfg;
    endfunction

    function bit cfg_equal(part_cfg_t a, part_cfg_t b);
      if (a.valid != b.valid || a.part != b.part || a.bank_log2 != b.bank_log2
          || a.dram_en != b.dram_en || a.dram_base != b.dram_base
          || a.dram_log2 != b.dram_log2) begin
        return 0;
      end
      for (int i = 0; i < (1 << a.bank_log2); i++) begin
        if (a.bank_list[i] != b.bank_list[i]) begin
          return 0;
        end
      end
      return 1;
    endfunction

    // Array reset: control state returns to the reset table, memory is kept
    function void array_reset();
      for (int n = 0; n < MAX_NODES; n++) begin
        tile_cfg[n]   = reset_cfg();
        bank_owned[n] = 1'b1;
        bank_owner[n] = '0;
        for (int t = 0; t < MAX_NODES; t++) begin
          resv_valid[n][t] = 1'b0;
          resv_row[n][t]   = 0;
        end
        for (int p = 0; p < N_PORTS; p++) begin
          port_q[n][p].delete();
        end
        net_q[n].delete();
      end
      expect_rsp.delete();
      expect_bank.delete();
      pending_link.delete();
      foreach (dma_xfer[c]) dma_xfer[c] = null;
      part_reset();
    endfunction

    function void set_tile_cfg(int tile, part_cfg_t cfg);
      tile_cfg[tile] = cfg;
    endfunction

    function void set_bank_owner(int bank, logic owned, logic [PART_W-1:0] owner);
      if (owned != bank_owned[bank] || owner != bank_owner[bank]) begin
        for (int t = 0; t < MAX_NODES; t++) begin
          resv_valid[bank][t] = 1'b0;
        end
      end
      bank_owned[bank] = owned;
      bank_owner[bank] = owner;
    endfunction

    function void fail(string msg);
      errors++;
      $error("jv_ref: %s", msg);
    endfunction

    // ------------------------------------------------------------------------
    // Shared memory access
    // ------------------------------------------------------------------------
    function void smem_write(int bank, int row, word_t data, wmask_t mask);
      word_t  d;
      wmask_t k;
      d = mem_data[bank].exists(row) ? mem_data[bank][row] : '0;
      k = mem_known[bank].exists(row) ? mem_known[bank][row] : '0;
      for (int i = 0; i < WORD_BYTES; i++) begin
        if (mask[i]) begin
          d[8*i+:8] = data[8*i+:8];
        end
      end
      mem_data[bank][row]  = d;
      mem_known[bank][row] = k | mask;
    endfunction

    function void smem_read(int bank, int row, output word_t data, output wmask_t known);
      data  = mem_data[bank].exists(row) ? mem_data[bank][row] : '0;
      known = mem_known[bank].exists(row) ? mem_known[bank][row] : '0;
    endfunction

    function bit smem_locate(int tile, logic [PADDR_W-1:0] addr, output int bank,
                             output int row);
      part_cfg_t   cfg;
      int unsigned offset;
      int unsigned word;
      int unsigned n;
      cfg    = tile_cfg[tile];
      offset = addr - SMEM_BASE;
      n      = 1 << cfg.bank_log2;
      word   = offset >> WORD_OFS_W;
      bank   = int'(cfg.bank_list[word & (n - 1)]);
      row    = int'(word >> cfg.bank_log2);
      return addr >= SMEM_BASE && offset < n * BANK_BYTES;
    endfunction

    function int check_word(int bank, int row, word_t actual);
      word_t  d;
      wmask_t k;
      smem_read(bank, row, d, k);
      for (int i = 0; i < WORD_BYTES; i++) begin
        if (k[i] && d[8*i+:8] != actual[8*i+:8]) begin
          fail($sformatf("memory bank %0d row %0d byte %0d: expected %02h, seen %02h",
                         bank, row, i, d[8*i+:8], actual[8*i+:8]));
          return 1;
        end
      end
      return 0;
    endfunction

    function void dump_memory(string file_name);
      int fd;
      fd = $fopen(file_name, "w");
      for (int b = 0; b < MAX_NODES; b++) begin
        foreach (mem_data[b][row]) begin
          $fdisplay(fd, "%0d %0d %h %h", b, row, mem_known[b][row], mem_data[b][row]);
        end
      end
      $fclose(fd);
    endfunction

    // ------------------------------------------------------------------------
    // DRAM image
    // ------------------------------------------------------------------------
    function void dram_update(longint axi_addr, logic [AXI_DW-1:0] data,
                              logic [AXI_DW/8-1:0] strb);
      longint word;
      int     half;
      word_t  d;
      wmask_t k;
      word = axi_addr >> WORD_OFS_W;
      half = int'(axi_addr[5]);
      if (dram_hist_data.exists(word)) begin
        d = dram_hist_data[word][$];
        k = dram_hist_known[word][$];
      end else begin
        d = '0;
        k = '0;
      end
      for (int i = 0; i < AXI_DW / 8; i++) begin
        if (strb[i]) begin
          d[8*(32*half+i)+:8] = data[8*i+:8];
          k[32*half+i]        = 1'b1;
        end
      end
      dram_hist_data[word].push_back(d);
      dram_hist_known[word].push_back(k);
    endfunction

    function void dram_preload(longint axi_addr, logic [AXI_DW-1:0] data,
                               logic [AXI_DW/8-1:0] strb);
      dram_update(axi_addr, data, strb);
    endfunction

    function void dram_write(longint axi_addr, logic [AXI_DW-1:0] data,
                             logic [AXI_DW/8-1:0] strb);
      dram_update(axi_addr, data, strb);
    endfunction

    function void dram_error_range(longint lo, longint hi, bit once = 1'b0);
      err_lo.push_back(lo);
      err_hi.push_back(hi);
      err_once.push_back(once);
      err_spent.push_back(1'b0);
    endfunction

    // A range with once set fails its first read only, as the DRAM model does
    function bit dram_is_error(longint axi_addr, bit read);
      foreach (err_lo[i]) begin
        if (axi_addr >= err_lo[i] && axi_addr < err_hi[i]) begin
          if (!err_once[i]) return 1;
          if (read && !err_spent[i]) begin
            err_spent[i] = 1'b1;
            return 1;
          end
        end
      end
      return 0;
    endfunction

    function int dram_version(longint axi_addr);
      longint word;
      word = axi_addr >> WORD_OFS_W;
      return dram_hist_data.exists(word) ? dram_hist_data[word].size() : 0;
    endfunction

    // ------------------------------------------------------------------------
    // Tile side: translation of a requester's request
    // ------------------------------------------------------------------------
    function void translate(jv_ref_txn t);
      part_cfg_t   cfg;
      int unsigned offset;
      int          bank;
      int          row;
      logic        atomic;
      cfg    = tile_cfg[t.tile];
      atomic = is_amo(t.op) || t.op == OP_LR || t.op == OP_SC;
      t.target = DEST_LOCAL_ERR;
      t.part   = cfg.part;
      if (!cfg.valid) begin
        return;
      end

      if (smem_locate(t.tile, t.addr, bank, row)) begin
        offset     = t.addr - SMEM_BASE;
        t.target   = DEST_BANK;
        t.dst_node = bank;
        t.net_addr = NET_ADDR_W'({row[BANK_ROW_W-1:0], offset[WORD_OFS_W-1:0]});
      end else if (t.addr >= DRAM_BASE && cfg.dram_en && !atomic
                   && longint'(t.addr - DRAM_BASE) < (longint'(1) << cfg.dram_log2)) begin
        t.target   = DEST_DRAM;
        t.dst_node = 0;
        t.net_addr = cfg.dram_base + NET_ADDR_W'(t.addr - DRAM_BASE);
      end else if (t.addr >= SYNC_BASE && t.addr < SYNC_BASE + SYNC_BYTES && !atomic
                   && t.port == PORT_LSU) begin
        t.target   = DEST_SYNC;
        t.dst_node = int'(n_nodes) - 1;
        t.net_addr = NET_ADDR_W'(t.addr - SYNC_BASE);
      end
    endfunction

    // Requester accepted a request
    function void tile_request(int tile, int port, int data_w, op_e op, size_e size,
                               logic [PADDR_W-1:0] addr, logic [511:0] wdata,
                               logic [63:0] wmask);
      jv_ref_txn t;
      int        block_bytes;
      int        base;
      t = new();
      t.id    = next_id++;
      t.tile  = tile;
      t.port  = port;
      t.op    = op;
      t.size  = size;
      t.addr  = addr;
      t.wdata = '0;
      t.wmask = '0;
      t.stamp = $time;
      t.issue_cycle = now_cycle;
      n_tile_req++;

      // Operand bytes into their places in the 64-byte word
      block_bytes = data_w / 8;
      base        = int'(addr[5:0]) & ~(block_bytes - 1);
      if (req_data_flits(op, size) != 0) begin
        for (int i = 0; i < block_bytes; i++) begin
          if (wmask[i]) begin
            t.wdata[8*(base+i)+:8] = wdata[8*i+:8];
            t.wmask[base+i]        = 1'b1;
          end
        end
      end

      if (port == PORT_ICACHE && op != OP_READ) begin
        fail($sformatf("%s: instruction cache request is not a read", t.show()));
      end

      translate(t);
      case (t.target)
        DEST_LOCAL_ERR: begin
          t.rsp        = new();
          t.rsp.what   = "local error";
          t.rsp.status = ST_ERR;
          t.rsp.flits  = 1;
          t.rsp.beat_checked = 1'b0;
          t.rsp.compare = '0;
          n_local_err++;
        end
        DEST_BANK: begin
          net_q[tile].push_back(t);
        end
        DEST_DRAM: begin
          t.rsp        = new();
          t.rsp.what   = "DRAM";
          t.rsp.status = dram_is_error(longint'(t.net_addr), op == OP_READ) ? ST_ERR : ST_OK;
          t.rsp.flits  = (t.rsp.status == ST_OK) ? int'(rsp_flits(op, size)) : 1;
          t.rsp.beat   = 2'd0;
          t.rsp.beat_checked = (t.rsp.status == ST_OK && op == OP_READ && size <= SZ_16);
          t.rsp.compare = '0;
          t.dram_version = dram_version(longint'(t.net_addr));
          dma_order_request(t);
          n_dram++;
        end
        default: begin
          t.rsp        = new();
          t.rsp.what   = "sync";
          t.rsp.flits  = 1;
          t.rsp.beat_checked = 1'b0;
          t.rsp.compare = '0;
          sync_request(t);
        end
      endcase
      if (clock_off[tile]) begin
        fail($sformatf("%s accepted while the tile clock is gated", t.show()));
      end
      port_q[tile][port].push_back(t);
    endfunction

    // ------------------------------------------------------------------------
    // Tile side: one response beat delivered to a requester
    // ------------------------------------------------------------------------
    function void tile_response(int tile, int port, status_e status, logic [1:0] beat,
                                logic last, logic [FLIT_DATA_W-1:0] data);
      jv_ref_txn t;
      jv_ref_rsp e;
      int        chunk;
      string     where;
      where = $sformatf("tile %0d %s response", tile, port_name(port));
      if (port_q[tile][port].size() == 0) begin
        fail($sformatf("%s with no request outstanding", where));
        return;
      end
      t = port_q[tile][port][0];
      e = t.rsp;
      if (e == null) begin
        fail($sformatf("%s for %s before the request reached its bank", where, t.show()));
        void'(port_q[tile][port].pop_front());
        return;
      end

      if (clock_off[tile]) begin
        fail($sformatf("%s for %s delivered while the tile clock is gated", where, t.show()));
      end
      if (t.target == DEST_SYNC) begin
        if (!last) begin
          fail($sformatf("%s for %s: sync response has more than one beat", where, t.show()));
        end
        sync_response(t, status, data);
        void'(port_q[tile][port].pop_front());
        n_tile_rsp++;
        return;
      end

      if (status != e.status) begin
        fail($sformatf("%s for %s: status %0d, expected %0d (%s)", where, t.show(), status,
                       e.status, e.show()));
      end
      if (e.flits == 4) begin
        if (beat != 2'(t.beats_seen)) begin
          fail($sformatf("%s for %s: beat %0d, expected %0d", where, t.show(), beat,
                         t.beats_seen));
        end
        chunk = t.beats_seen;
      end else begin
        if (e.beat_checked && beat != e.beat) begin
          fail($sformatf("%s for %s: beat %0d, expected %0d", where, t.show(), beat, e.beat));
        end
        chunk = int'(t.addr[5:4]);
      end
      compare_chunk(where, t, e, chunk, data);
      if (t.target == DEST_DRAM && e.status == ST_OK && t.op == OP_READ) begin
        check_dram_chunk(where, t, chunk, data);
        dma_order_read(where, t, chunk, data);
      end

      t.beats_seen++;
      if (last != (t.beats_seen == e.flits)) begin
        fail($sformatf("%s for %s: last=%0d on beat %0d of %0d", where, t.show(), last,
                       t.beats_seen, e.flits));
      end
      if (last || t.beats_seen >= e.flits) begin
        void'(port_q[tile][port].pop_front());
        n_tile_rsp++;
      end
    endfunction

    function void compare_chunk(string where, jv_ref_txn t, jv_ref_rsp e, int chunk,
                                logic [FLIT_DATA_W-1:0] data);
      for (int i = 0; i < 16; i++) begin
        if (e.compare[16*chunk+i] && e.data[8*(16*chunk+i)+:8] !== data[8*i+:8]) begin
          fail($sformatf("%s for %s: byte %0d is %02h, expected %02h (%s)", where, t.show(),
                         16 * chunk + i, data[8*i+:8], e.data[8*(16*chunk+i)+:8], e.show()));
          return;
        end
      end
    endfunction

    // A DRAM read may return any value its word held from issue to now
    function void check_dram_chunk(string where, jv_ref_txn t, int chunk,
                                   logic [FLIT_DATA_W-1:0] data);
      longint word;
      wmask_t want;
      int     first;
      bit     match;
      bit     any;
      word = longint'(t.net_addr) >> WORD_OFS_W;

      // Content unknown when the request was issued, so any value is right
      if (!dram_hist_data.exists(word) || t.dram_version == 0) begin
        return;
      end
      want  = access_mask(t.addr[5:0], t.size);
      first = t.dram_version - 1;
      match = 0;
      any   = 0;
      for (int v = first; v < dram_hist_data[word].size(); v++) begin
        bit ok;
        ok = 1;
        for (int i = 0; i < 16; i++) begin
          int b;
          b = 16 * chunk + i;
          if (want[b] && dram_hist_known[word][v][b]) begin
            any = 1;
            if (dram_hist_data[word][v][8*b+:8] !== data[8*i+:8]) begin
              ok = 0;
            end
          end
        end
        match |= ok;
      end
      if (any) begin
        n_dram_data_checks++;
        if (!match) begin
          fail($sformatf("%s for %s: DRAM data %h matches no value of AXI word %h", where,
                         t.show(), data, word << WORD_OFS_W));
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Bank side: request accepted by the bank
    // ------------------------------------------------------------------------
    function void bank_request(int bank, jv_ref_req_pkt p);
      jv_ref_rsp e;
      int        key;
      int        src_tile;
      int        row;
      int        offset;
      int        chunk;
      word_t     data;
      wmask_t    mask;
      word_t     old_data;
      wmask_t    old_known;
      string     what;
      n_bank_req++;

      what = $sformatf("bank %0d request op=%s size=%0d addr=%h from %0d.%0d tag %0d", bank,
                       p.head.op.name(), 1 << int'(p.head.size), p.head.addr,
                       p.head.src.node, p.head.src.ep, p.head.tag);

      // Packet form
      if (p.dst.node != NODE_W'(bank) || p.dst.ep != EP_BANK) begin
        fail($sformatf("%s: delivered with destination %0d.%0d", what, p.dst.node, p.dst.ep));
      end
      if (p.vc != req_vc(p.dst)) begin
        fail($sformatf("%s: request on VC %0d", what, p.vc));
      end
      if (p.flits.size() != int'(req_data_flits(p.head.op, p.head.size))) begin
        fail($sformatf("%s: %0d data flits", what, p.flits.size()));
        return;
      end
      if (p.head.addr[NET_ADDR_W-1:BANK_ADDR_W] != '0) begin
        fail($sformatf("%s: address beyond the bank", what));
      end

      row    = int'(p.head.addr[BANK_ADDR_W-1:WORD_OFS_W]);
      offset = int'(p.head.addr[WORD_OFS_W-1:0]);
      chunk  = offset >> 4;

      // Data flits into the 64-byte word
      data = '0;
      mask = '0;
      if (p.flits.size() == 1) begin
        data[128*chunk+:128] = p.flits[0].data;
        mask[16*chunk+:16]   = p.flits[0].mask;
      end else begin
        foreach (p.flits[k]) begin
          data[128*k+:128] = p.flits[k].data;
          mask[16*k+:16]   = p.flits[k].mask;
        end
      end

      // Match with the oldest request of the source tile to this bank
      src_tile = -1;
      if (p.head.src.ep == EP_TILE) begin
        src_tile = int'(p.head.src.node);
        match_tile(bank, p, row, data, mask, what);
      end else begin
        n_foreign++;
      end

      // Tag unique among the source's outstanding requests
      key = {p.head.src, p.head.tag};
      if (expect_rsp.exists(key)) begin
        fail($sformatf("%s: tag already outstanding", what));
      end

      // Prediction
      e = new();
      e.what         = what;
      e.status       = ST_OK;
      e.flits        = 1;
      e.beat         = 2'd0;
      e.beat_checked = 1'b1;
      e.chunk        = chunk;
      e.data         = '0;
      e.compare      = '0;
      smem_read(bank, row, old_data, old_known);

      if (!bank_owned[bank] || p.head.part != bank_owner[bank]) begin
        e.status       = ST_ERR;
        e.beat_checked = 1'b0;
        n_owner_err++;
      end else begin
        case (p.head.op)
          OP_READ, OP_LR: begin
            e.flits   = int'(rsp_flits(p.head.op, p.head.size));
            e.data    = old_data;
            e.compare = old_known & access_mask(6'(offset), p.head.size);
            e.beat_checked = (e.flits == 1);
            if (p.head.op == OP_LR && src_tile >= 0) begin
              resv_valid[bank][src_tile] = 1'b1;
              resv_row[bank][src_tile]   = row;
            end
          end
          OP_WRITE: begin
            e.beat_checked = 1'b0;
            check_mask_size(what, p.head, mask);
            smem_write(bank, row, data, mask);
            clear_reservations(bank, row);
          end
          OP_SC: begin
            bit success;
            check_mask_exact(what, p.head, mask);
            success = src_tile >= 0 && resv_valid[bank][src_tile]
                      && resv_row[bank][src_tile] == row;
            if (src_tile >= 0) begin
              resv_valid[bank][src_tile] = 1'b0;
            end
            if (success) begin
              smem_write(bank, row, data, access_mask(6'(offset), p.head.size));
              clear_reservations(bank, row);
              n_sc_ok++;
            end else begin
              n_sc_fail++;
            end
            e.data[8*offset+:8] = success ? 8'd0 : 8'd1;
            e.compare = access_mask(6'(offset), p.head.size);
          end
          default: begin
            if (is_amo(p.head.op)) begin
              predict_amo(bank, row, offset, p.head, data, mask, old_data, old_known, e);
            end else begin
              fail($sformatf("%s: unknown operation", what));
            end
          end
        endcase
      end

      expect_rsp[key]  = e;
      expect_bank[key] = bank;
    endfunction

    function void predict_amo(int bank, int row, int offset, req_head_t head, word_t data,
                              wmask_t mask, word_t old_data, wmask_t old_known,
                              jv_ref_rsp e);
      int unsigned bytes;
      logic [63:0] old_value;
      logic [63:0] operand;
      logic [63:0] result;
      wmask_t      amask;
      word_t       new_data;
      bytes = 1 << int'(head.size);
      amask = access_mask(6'(offset), head.size);
      check_mask_exact(e.what, head, mask);
      if (bytes != 4 && bytes != 8) begin
        fail($sformatf("%s: AMO of %0d bytes", e.what, bytes));
        return;
      end
      old_value = '0;
      operand   = '0;
      for (int i = 0; i < int'(bytes); i++) begin
        old_value[8*i+:8] = old_data[8*(offset+i)+:8];
        operand[8*i+:8]   = data[8*(offset+i)+:8];
      end
      result   = amo_result(head.op, old_value, operand, bytes);
      new_data = '0;
      for (int i = 0; i < int'(bytes); i++) begin
        new_data[8*(offset+i)+:8] = result[8*i+:8];
      end
      e.data    = old_data;
      e.compare = old_known & amask;

      // A result from unknown old bytes stays unknown, except for swap
      if ((old_known & amask) == amask || head.op == OP_AMOSWAP) begin
        smem_write(bank, row, new_data, amask);
      end else begin
        mem_known[bank][row] = old_known & ~amask;
      end
      clear_reservations(bank, row);
    endfunction

    function void clear_reservations(int bank, int row);
      for (int t = 0; t < MAX_NODES; t++) begin
        if (resv_valid[bank][t] && resv_row[bank][t] == row) begin
          resv_valid[bank][t] = 1'b0;
        end
      end
    endfunction

    // A write mask must stay inside the access
    function void check_mask_size(string what, req_head_t head, wmask_t mask);
      wmask_t allowed;
      allowed = access_mask(head.addr[5:0], head.size);
      if ((mask & ~allowed) != '0) begin
        fail($sformatf("%s: byte mask %h outside the access", what, mask));
      end
    endfunction

    // AMO and SC operands cover exactly their bytes
    function void check_mask_exact(string what, req_head_t head, wmask_t mask);
      if (mask != access_mask(head.addr[5:0], head.size)) begin
        fail($sformatf("%s: byte mask %h, expected %h", what, mask,
                       access_mask(head.addr[5:0], head.size)));
      end
    endfunction

    // Packet against the oldest request of its tile to this bank
    function void match_tile(int bank, jv_ref_req_pkt p, int row, word_t data, wmask_t mask,
                             string what);
      int        tile;
      jv_ref_txn t;
      int        index;
      tile  = int'(p.head.src.node);
      index = -1;
      foreach (net_q[tile][i]) begin
        if (net_q[tile][i].dst_node == bank) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        fail($sformatf("%s: no request of tile %0d outstanding to this bank", what, tile));
        return;
      end

      // Requests the NI accepted in one cycle may leave in either order
      for (int i = index + 1; i < net_q[tile].size(); i++) begin
        if (net_q[tile][i].stamp != net_q[tile][index].stamp) begin
          break;
        end
        if (net_q[tile][index].op != p.head.op || net_q[tile][index].net_addr != p.head.addr
            || net_q[tile][index].size != p.head.size) begin
          if (net_q[tile][i].dst_node == bank && net_q[tile][i].op == p.head.op
              && net_q[tile][i].net_addr == p.head.addr && net_q[tile][i].size == p.head.size) begin
            index = i;
          end
        end
      end
      t = net_q[tile][index];
      net_q[tile].delete(index);
      t.arrived = 1'b1;

      if (p.head.op != t.op || p.head.size != t.size || p.head.addr != t.net_addr) begin
        fail($sformatf("%s: oldest request of tile %0d to this bank is %s (addr %h)", what,
                       tile, t.show(), t.net_addr));
        return;
      end
      if (p.head.part != t.part) begin
        fail($sformatf("%s: partition %0d, expected %0d", what, p.head.part, t.part));
      end
      if (mask != t.wmask) begin
        fail($sformatf("%s: byte mask %h, requester gave %h for %s", what, mask, t.wmask,
                       t.show()));
      end
      for (int i = 0; i < WORD_BYTES; i++) begin
        if (mask[i] && data[8*i+:8] !== t.wdata[8*i+:8]) begin
          fail($sformatf("%s: data byte %0d is %02h, requester gave %02h", what, i,
                         data[8*i+:8], t.wdata[8*i+:8]));
          break;
        end
      end
      pending_link[{p.head.src, p.head.tag}] = t;
    endfunction

    // ------------------------------------------------------------------------
    // Bank side: response leaving the bank
    // ------------------------------------------------------------------------
    function void bank_response(int bank, jv_ref_rsp_pkt p);
      jv_ref_rsp e;
      jv_ref_txn t;
      int        key;
      string     what;
      n_bank_rsp++;
      key  = {p.dst, p.flits[0].tag};
      what = $sformatf("bank %0d response to %0d.%0d tag %0d", bank, p.dst.node, p.dst.ep,
                       p.flits[0].tag);
      if (!expect_rsp.exists(key) || expect_bank[key] != bank) begin
        fail($sformatf("%s: no request outstanding with this source and tag", what));
        return;
      end
      e = expect_rsp[key];
      expect_rsp.delete(key);
      expect_bank.delete(key);

      if (p.flits[0].status != e.status) begin
        fail($sformatf("%s: status %0d, expected %0d (%s)", what, p.flits[0].status, e.status,
                       e.show()));
      end
      if (p.flits.size() != e.flits) begin
        fail($sformatf("%s: %0d flits, expected %0d (%s)", what, p.flits.size(), e.flits,
                       e.show()));
      end
      foreach (p.flits[k]) begin
        int chunk;
        if (p.flits[k].tag != p.flits[0].tag || p.flits[k].status != p.flits[0].status) begin
          fail($sformatf("%s: tag or status changes inside the packet", what));
        end
        if (e.flits == 4) begin
          chunk = k;
          if (p.flits[k].beat != 2'(k)) begin
            fail($sformatf("%s: flit %0d has beat %0d", what, k, p.flits[k].beat));
          end
        end else begin
          chunk = e.chunk;
          if (e.beat_checked && p.flits[k].beat != e.beat) begin
            fail($sformatf("%s: beat %0d, expected %0d (%s)", what, p.flits[k].beat, e.beat,
                           e.show()));
          end
        end
        if (chunk < 4) begin
          for (int i = 0; i < 16; i++) begin
            if (e.compare[16*chunk+i]
                && e.data[8*(16*chunk+i)+:8] !== p.flits[k].data[8*i+:8]) begin
              fail($sformatf("%s: byte %0d is %02h, expected %02h (%s)", what, 16 * chunk + i,
                             p.flits[k].data[8*i+:8], e.data[8*(16*chunk+i)+:8], e.show()));
              break;
            end
          end
        end
      end

      // Hand the checked response to the requester's transaction
      if (pending_link.exists(key)) begin
        t = pending_link[key];
        pending_link.delete(key);
        t.rsp = e;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Partition table: reset and register map
    // ------------------------------------------------------------------------
    function void part_reset();
      if (active == null) begin
        active  = new();
        shadow  = new();
        pending = new();
      end
      n_parts = n_partitions(n_nodes);
      active.reset(n_nodes, n_parts);
      shadow.reset(n_nodes, n_parts);
      pending.reset(n_nodes, n_parts);
      busy          = 1'b0;
      epoch         = '0;
      next_epoch    = '0;
      last_result   = PRES_OK;
      forced_result = -1;
      drain_timeout = DRAIN_TIMEOUT_RESET;
      pwr_timeout   = PWR_TIMEOUT_RESET;
      outcomes.delete();
      outcome_running.delete();
      host_addr.delete();
      host_data.delete();
      host_strb.delete();
      host_busy.delete();
      read_ends.delete();
      for (int t = 0; t < MAX_NODES; t++) begin
        tile_ack[t] = '0;
        bank_ack[t] = '0;
      end
      clear_commit_marks();
      clock_off     = '0;
      quiesce_seen  = '0;
      quiesce_level = '0;
      tile_in_reset = '0;
      sync_reset();
    endfunction

    function void clear_commit_marks();
      affected  = '0;
      cfg_due   = '0;
      cfg_got   = '0;
      bank_due  = '0;
      bank_got  = '0;
      reset_due = '0;
      epoch_got = 1'b0;
      sync_got  = 1'b0;
      sys_got   = 1'b0;
    endfunction

    function int unsigned outstanding(int tile, int port);
      return port_q[tile][port].size();
    endfunction

    // Tiles that saw quiesce rise since the last accepted COMMIT
    function logic [MAX_NODES-1:0] quiesced_by_commit();
      return quiesce_seen;
    endfunction

    // A sequence holds BUSY until its last interrupt, a rejected one included
    function bit sequence_busy();
      return outcomes.size() != 0;
    endfunction

    // Register kinds inside the partition range
    typedef enum int {
      KIND_NONE,
      KIND_PART,
      KIND_TILE,
      KIND_LOAD,
      KIND_COMMIT,
      KIND_ABORT,
      KIND_STATUS,
      KIND_TIMEOUT
    } kind_e;

    function kind_e part_reg_kind(logic [15:0] addr, output int index, output logic [5:0] offset);
      logic [15:0] a;
      a      = {addr[15:2], 2'b00};
      index  = 0;
      offset = '0;
      if (a >= REG_PART_BASE && a < REG_PART_BASE + 16'(PART_REG_STRIDE * MAX_PARTITIONS)) begin
        index  = int'((a - REG_PART_BASE) / PART_REG_STRIDE);
        offset = 6'((a - REG_PART_BASE) % PART_REG_STRIDE);
        if (index < int'(n_parts) && offset <= PREG_DRAM_HI) return KIND_PART;
        return KIND_NONE;
      end
      if (a >= REG_TILE_CFG && a < REG_TILE_CFG + 16'(4 * n_nodes)) begin
        index = int'((a - REG_TILE_CFG) >> 2);
        return KIND_TILE;
      end
      case (a)
        REG_COMMIT:        return KIND_COMMIT;
        REG_ABORT:         return KIND_ABORT;
        REG_PART_STATUS:   return KIND_STATUS;
        REG_DRAIN_TIMEOUT: return KIND_TIMEOUT;
        REG_PWR_TIMEOUT:   return KIND_TIMEOUT;
        REG_SHADOW_LOAD:   return KIND_LOAD;
        default:           return KIND_NONE;
      endcase
    endfunction

    function logic [31:0] shadow_value(kind_e kind, int index, logic [5:0] offset);
      part_cfg_t   c;
      logic [31:0] v;
      v = '0;
      if (kind == KIND_TILE) begin
        v[1:0]        = shadow.pwr[index];
        v[TCFG_HALT]  = shadow.halt[index];
        v[TCFG_RESET] = shadow.reset_req[index];
        return v;
      end
      c = shadow.part[index];
      case (offset)
        PREG_CTRL: begin
          v[0]     = c.valid;
          v[6:4]   = c.bank_log2;
          v[8]     = c.dram_en;
          v[20:16] = c.dram_log2;
        end
        PREG_MEMBERS: v = 32'(shadow.members[index]);
        PREG_BANKS0:  for (int i = 0; i < 8; i++) v[4*i+:4] = 4'(c.bank_list[i]);
        PREG_BANKS1:  for (int i = 0; i < 8; i++) v[4*i+:4] = 4'(c.bank_list[8+i]);
        PREG_DRAM_LO: v = c.dram_base[31:0];
        PREG_DRAM_HI: v[7:0] = c.dram_base[39:32];
        default:      v = '0;
      endcase
      return v;
    endfunction

    function void shadow_store(kind_e kind, int index, logic [5:0] offset, logic [31:0] data,
                               logic [3:0] strb);
      logic [31:0] v;
      v = shadow_value(kind, index, offset);
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) v[8*b+:8] = data[8*b+:8];
      end
      if (kind == KIND_TILE) begin
        shadow.pwr[index]       = v[1:0];
        shadow.halt[index]      = v[TCFG_HALT];
        shadow.reset_req[index] = v[TCFG_RESET];
        return;
      end
      case (offset)
        PREG_CTRL: begin
          shadow.part[index].valid     = v[0];
          shadow.part[index].bank_log2 = v[6:4];
          shadow.part[index].dram_en   = v[8];
          shadow.part[index].dram_log2 = v[20:16];
        end
        PREG_MEMBERS: shadow.members[index] = MAX_NODES'(v) & MAX_NODES'((64'd1 << n_nodes) - 1);
        PREG_BANKS0:  for (int i = 0; i < 8; i++) shadow.part[index].bank_list[i] = v[4*i+:4];
        PREG_BANKS1:  for (int i = 0; i < 8; i++) shadow.part[index].bank_list[8+i] = v[4*i+:4];
        PREG_DRAM_LO: shadow.part[index].dram_base[31:0] = v;
        PREG_DRAM_HI: shadow.part[index].dram_base[39:32] = v[7:0];
        default: ;
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // Host register bus, seen at the AXI4-Lite port
    // ------------------------------------------------------------------------
    // A COMMIT or ABORT acts when the write is accepted, because the
    // controller may answer it with an interrupt before the B response.
    function void host_write_issue(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
      int         index;
      logic [5:0] offset;
      kind_e      kind;
      host_addr.push_back(addr);
      host_data.push_back(data);
      host_strb.push_back(strb);
      host_busy.push_back(sequence_busy());
      if (addr < REG_PART_BASE || addr >= PREG_END) return;
      kind = part_reg_kind(addr, index, offset);
      if (kind == KIND_COMMIT && strb[0] && data[0]) commit_write();
      if (kind == KIND_ABORT && strb[0] && data[0]) abort_write();
    endfunction

    function void host_write_done(logic [1:0] resp);
      logic [15:0] addr;
      logic [31:0] data;
      logic [ 3:0] strb;
      bit          was_busy;
      kind_e       kind;
      int          index;
      logic [ 5:0] offset;
      bit          ok;
      if (host_addr.size() == 0) begin
        fail("host write response without a write");
        return;
      end
      addr     = host_addr.pop_front();
      data     = host_data.pop_front();
      strb     = host_strb.pop_front();
      was_busy = host_busy.pop_front();
      if (addr >= HMB_TX_HI && addr < HMB_END) begin
        host_mbox_write(addr, data, strb, resp);
        return;
      end
      if (addr < REG_PART_BASE || addr >= PREG_END) return;
      n_part_writes++;
      ok   = resp == AXI_OKAY;
      kind = part_reg_kind(addr, index, offset);
      case (kind)
        KIND_NONE: begin
          if (ok) fail($sformatf("write to unmapped partition offset %h answered OKAY", addr));
        end
        KIND_STATUS: begin
          if (!ok) fail($sformatf("write to PART_STATUS answered %0d", resp));
        end
        KIND_COMMIT, KIND_ABORT: begin
          if (!ok) fail($sformatf("write %h to %h answered %0d, expected OKAY", data, addr, resp));
        end
        default: begin
          // A sequence that ended between the write and its answer may go
          // either way, so only a steady state decides the expected answer
          if (was_busy && sequence_busy() && ok) begin
            fail($sformatf("write %h to %h answered OKAY while a commit runs", data, addr));
          end else if (!was_busy && !sequence_busy() && !ok) begin
            fail($sformatf("write %h to %h answered %0d with no commit running", data, addr,
                           resp));
          end
          if (ok && kind == KIND_TIMEOUT) begin
            for (int b = 0; b < 2; b++) begin
              if (strb[b] && addr[3:2] == REG_DRAIN_TIMEOUT[3:2]) begin
                drain_timeout[8*b+:8] = data[8*b+:8];
              end
              if (strb[b] && addr[3:2] == REG_PWR_TIMEOUT[3:2]) begin
                pwr_timeout[8*b+:8] = data[8*b+:8];
              end
            end
          end else if (ok && kind == KIND_LOAD) begin
            if (strb[0] && data[0]) begin
              shadow = active.copy();
              for (int t = 0; t < MAX_NODES; t++) shadow.reset_req[t] = 1'b0;
            end
          end else if (ok) begin
            shadow_store(kind, index, offset, data, strb);
          end
        end
      endcase
    endfunction

    function void host_read_issue();
      read_ends.push_back(n_ended);
    endfunction

    function void host_read(logic [15:0] addr, logic [31:0] data, logic [1:0] resp);
      kind_e       kind;
      int          index;
      logic [ 5:0] offset;
      logic [31:0] want;
      logic [31:0] care;
      int unsigned ends_at_issue;
      ends_at_issue = (read_ends.size() != 0) ? read_ends.pop_front() : n_ended;
      if (addr >= HMB_TX_HI && addr < HMB_END) begin
        host_mbox_read(addr, data, resp);
        return;
      end
      if (addr < REG_PART_BASE || addr >= PREG_END) return;
      n_part_reads++;
      kind = part_reg_kind(addr, index, offset);
      if (kind == KIND_NONE) begin
        if (resp != AXI_SLVERR || data != 0) begin
          fail($sformatf("read of unmapped partition offset %h: resp %0d data %h", addr, resp,
                         data));
        end
        return;
      end
      if (resp != AXI_OKAY) begin
        fail($sformatf("read of partition register %h answered %0d", addr, resp));
        return;
      end
      care = '1;
      case (kind)
        KIND_PART, KIND_TILE: want = shadow_value(kind, index, offset);
        KIND_TIMEOUT: begin
          want = (addr[3:2] == REG_DRAIN_TIMEOUT[3:2]) ? drain_timeout : pwr_timeout;
          care = 32'h0000_FFFF;
        end
        KIND_STATUS: begin
          // The register is sampled several cycles before the response, so
          // a commit that ended in between leaves the read undecided
          if (sequence_busy() || ends_at_issue != n_ended) return;
          want = {16'd0, epoch, 1'b0, 3'(last_result), 4'b0000};
          care = 32'h0000_FF71;
        end
        default: want = '0;
      endcase
      if ((data & care) != (want & care)) begin
        fail($sformatf("partition register %h reads %h, model expects %h (mask %h)", addr, data,
                       want, care));
      end
    endfunction

    // A test that forces a timeout names the result of its next valid commit
    function void expect_commit_result(part_result_e result);
      forced_result = int'(result);
    endfunction

    function bit commit_idle();
      return !sequence_busy();
    endfunction

    // ------------------------------------------------------------------------
    // Commit: validation, classification and the next epoch
    // ------------------------------------------------------------------------
    function bit validate(jv_ref_table s, output string why);
      int unsigned max_log2;
      int          owner    [MAX_NODES];
      max_log2 = $clog2(n_nodes);
      why      = "";
      foreach (owner[b]) owner[b] = -1;
      for (int p = 0; p < int'(n_parts); p++) begin
        if (!s.part[p].valid) continue;
        if (s.part[p].bank_log2 > max_log2) begin
          why = $sformatf("partition %0d bank_log2 %0d", p, s.part[p].bank_log2);
          return 0;
        end
        for (int i = 0; i < (1 << s.part[p].bank_log2); i++) begin
          int b;
          b = int'(s.part[p].bank_list[i]);
          if (b >= int'(n_nodes)) begin
            why = $sformatf("partition %0d lists bank %0d", p, b);
            return 0;
          end
          if (owner[b] >= 0) begin
            why = $sformatf("bank %0d listed twice (partitions %0d and %0d)", b, owner[b], p);
            return 0;
          end
          owner[b] = p;
        end
        if (s.part[p].dram_en) begin
          if (s.part[p].dram_log2 < 6 || s.part[p].dram_log2 > 31) begin
            why = $sformatf("partition %0d dram_log2 %0d", p, s.part[p].dram_log2);
            return 0;
          end
          if ((s.part[p].dram_base & ((DRAM_AW'(1) << s.part[p].dram_log2) - 1)) != 0) begin
            why = $sformatf("partition %0d DRAM base %h not aligned", p, s.part[p].dram_base);
            return 0;
          end
        end
      end
      for (int t = 0; t < int'(n_nodes); t++) begin
        int p;
        p = s.part_of(t, n_parts);
        if (p == -2) begin
          why = $sformatf("tile %0d in two partitions", t);
          return 0;
        end
        if (p >= 0 && !s.part[p].valid) begin
          why = $sformatf("tile %0d in invalid partition %0d", t, p);
          return 0;
        end
        if (s.pwr[t] == 2'd3) begin
          why = $sformatf("tile %0d power state 3", t);
          return 0;
        end
        if (s.reset_req[t] && (s.pwr[t] != PWR_ON || active.pwr[t] != PWR_ON)) begin
          why = $sformatf("reset of tile %0d, which is not powered on", t);
          return 0;
        end
      end
      return 1;
    endfunction

    function void classify();
      for (int t = 0; t < int'(n_nodes); t++) begin
        int   was;
        int   now;
        logic hit;
        was = active.part_of(t, n_parts);
        now = pending.part_of(t, n_parts);
        hit = was != now || active.pwr[t] != pending.pwr[t] || pending.reset_req[t];
        if (was >= 0 && (!active.same_banks(pending, was) || !active.same_dram(pending, was))) begin
          hit = 1'b1;
        end
        if (now >= 0 && (!active.same_banks(pending, now) || !active.same_dram(pending, now))) begin
          hit = 1'b1;
        end
        affected[t]  = hit;
        cfg_due[t]   = hit && pending.pwr[t] == PWR_ON;
        reset_due[t] = pending.reset_req[t]
                       || (active.pwr[t] == PWR_POWER && pending.pwr[t] == PWR_ON);
      end
      for (int b = 0; b < int'(n_nodes); b++) begin
        bank_due[b] = active.bank_owner(b, n_parts) != pending.bank_owner(b, n_parts);
      end
    endfunction

    // First value after the current epoch, skipping 0, that no awaited
    // receiver reports
    function epoch_t pick_epoch();
      epoch_t e;
      bit     taken;
      e = epoch;
      for (int k = 0; k < 256; k++) begin
        e     = (e == 8'd255) ? 8'd1 : e + 8'd1;
        taken = 1'b0;
        for (int n = 0; n < int'(n_nodes); n++) begin
          if (cfg_due[n] && tile_ack[n] == e) taken = 1'b1;
          if (bank_due[n] && bank_ack[n] == e) taken = 1'b1;
        end
        if (!taken) return e;
      end
      fail("no free epoch value");
      return e;
    endfunction

    function void commit_write();
      string why;
      if (busy) begin
        // Several COMMIT writes in one sequence give one BUSY result
        if (outcomes[$] != PRES_BUSY || outcome_running[$]) begin
          outcomes.push_back(PRES_BUSY);
          outcome_running.push_back(1'b0);
        end
        $display("jv_ref: COMMIT while busy, expect BUSY");
        return;
      end
      if (!validate(shadow, why)) begin
        outcomes.push_back(PRES_INVALID);
        outcome_running.push_back(1'b0);
        for (int t = 0; t < MAX_NODES; t++) shadow.reset_req[t] = 1'b0;
        $display("jv_ref: COMMIT of an invalid table (%s), expect INVALID", why);
        return;
      end
      pending = shadow.copy();
      clear_commit_marks();
      quiesce_seen = '0;
      classify();
      next_epoch = pick_epoch();
      busy       = 1'b1;
      outcomes.push_back(forced_result >= 0 ? part_result_e'(forced_result) : PRES_OK);
      outcome_running.push_back(1'b1);
      forced_result = -1;
      n_commits++;
      $display("jv_ref: COMMIT accepted, epoch %0d to %0d, affected %h, configured %h, banks %h",
               epoch, next_epoch, affected, cfg_due, bank_due);
    endfunction

    // An ABORT before the switch ends the running commit
    function void abort_write();
      if (!busy || epoch_got) return;
      foreach (outcomes[i]) begin
        if (outcome_running[i]) outcomes[i] = PRES_ABORTED;
      end
      $display("jv_ref: ABORT before the switch, expect ABORTED");
    endfunction

    // ------------------------------------------------------------------------
    // Observations at the controller's outputs, compared with the prediction
    // ------------------------------------------------------------------------
    function void ctrl_irq(logic [1:0] pulse);
      part_result_e r;
      bit           running;
      if (outcomes.size() == 0) begin
        fail($sformatf("controller interrupt %b with no commit outstanding", pulse));
        return;
      end
      r       = outcomes.pop_front();
      running = outcome_running.pop_front();
      if ((r == PRES_OK) != (pulse == 2'b01) || pulse == 2'b11 || pulse == 2'b00) begin
        fail($sformatf("commit ends with interrupt %b, expected result %s", pulse, r.name()));
      end
      if (running) finish_commit(r);
      last_result = r;
      n_results[r]++;
      n_ended++;
      $display("jv_ref: commit ended, result %s, epoch %0d", r.name(), epoch);
    endfunction

    function void finish_commit(part_result_e r);
      if (r == PRES_OK || r == PRES_GATE_TIMEOUT) begin
        if (!epoch_got) fail($sformatf("commit ended %s without epoch %0d", r.name(), next_epoch));
        if (!sync_got) fail("commit ended without a new configuration to the sync unit");
        if (!sys_got) fail("commit ended without a new configuration to the system port");
        for (int n = 0; n < int'(n_nodes); n++) begin
          if (cfg_due[n] && !cfg_got[n]) begin
            fail($sformatf("commit ended without a new configuration for tile %0d", n));
          end
          if (bank_due[n] && !bank_got[n]) begin
            fail($sformatf("commit ended without a new owner for bank %0d", n));
          end
        end
        active = pending.copy();
        for (int t = 0; t < MAX_NODES; t++) begin
          active.reset_req[t] = 1'b0;
          if (cfg_due[t]) tile_ack[t] = next_epoch;
          if (bank_due[t]) bank_ack[t] = next_epoch;
          if (affected[t] && pending.pwr[t] == PWR_POWER) tile_ack[t] = '0;
        end
        epoch = next_epoch;
      end else if (epoch_got || cfg_got != '0 || bank_got != '0 || sync_got || sys_got) begin
        fail($sformatf("commit ended %s after its new configuration was sent", r.name()));
      end
      for (int t = 0; t < MAX_NODES; t++) shadow.reset_req[t] = 1'b0;
      busy = 1'b0;
      clear_commit_marks();
    endfunction

    function void ctrl_epoch(epoch_t e);
      if (!busy) begin
        fail($sformatf("controller epoch moves to %0d with no commit running", e));
      end else if (e != next_epoch) begin
        fail($sformatf("controller epoch moves to %0d, expected %0d", e, next_epoch));
      end
      epoch_got = 1'b1;
    endfunction

    function part_cfg_t predicted_entry(int tile);
      part_cfg_t want;
      int        p;
      p = pending.part_of(tile, n_parts);
      if (p >= 0 && pending.part[p].valid) begin
        want      = pending.part[p];
        want.part = PART_W'(p);
      end else begin
        want       = pending.part[0];
        want.part  = '0;
        want.valid = 1'b0;
      end
      return want;
    endfunction

    function void ctrl_tile_cfg(int tile, tile_cfg_t c);
      part_cfg_t want;
      if (!busy || !cfg_due[tile]) begin
        // A gated tile may be sent the configuration it gets at power-up
        if (busy && affected[tile] && pending.pwr[tile] != PWR_ON) return;
        fail($sformatf("configuration of tile %0d changes (epoch %0d) outside a commit that configures it", tile, c.epoch));
        return;
      end
      want = predicted_entry(tile);
      if (c.epoch != next_epoch) begin
        fail($sformatf("tile %0d configuration epoch %0d, expected %0d", tile, c.epoch,
                       next_epoch));
      end
      if (!cfg_equal(c.part, want) || c.part.valid != want.valid) begin
        fail($sformatf("tile %0d configuration: partition %0d valid %0b banks 2^%0d, expected partition %0d valid %0b banks 2^%0d", tile, c.part.part, c.part.valid,
                       c.part.bank_log2, want.part, want.valid, want.bank_log2));
      end
      for (int p = 0; p < N_PORTS; p++) begin
        if (port_q[tile][p].size() != 0) begin
          fail($sformatf("tile %0d reconfigured with %0d %s requests outstanding", tile,
                         port_q[tile][p].size(), port_name(p)));
        end
      end
      tile_cfg[tile] = want;
      cfg_got[tile]  = 1'b1;
      n_cfg_checked++;
    endfunction

    function void ctrl_bank_cfg(int bank, bank_cfg_t c);
      int want;
      want = pending.bank_owner(bank, n_parts);
      if (!busy || !bank_due[bank]) begin
        fail($sformatf("owner of bank %0d changes (epoch %0d) outside a commit that moves it",
                       bank, c.epoch));
        return;
      end
      if (c.epoch != next_epoch) begin
        fail($sformatf("bank %0d configuration epoch %0d, expected %0d", bank, c.epoch,
                       next_epoch));
      end
      if (c.owned != (want >= 0) || (want >= 0 && int'(c.owner) != want)) begin
        fail($sformatf("bank %0d owner %0d (owned %0b), expected %0d", bank, c.owner, c.owned,
                       want));
      end
      set_bank_owner(bank, want >= 0, PART_W'(want < 0 ? 0 : want));
      bank_got[bank] = 1'b1;
      n_cfg_checked++;
    endfunction

    function void ctrl_sync_cfg(logic [MAX_NODES-1:0] tile_valid,
                                logic [MAX_NODES-1:0][PART_W-1:0] tile_part, epoch_t e);
      if (!busy) begin
        fail($sformatf("sync unit configuration changes (epoch %0d) with no commit running", e));
        return;
      end
      if (e != next_epoch) begin
        fail($sformatf("sync unit configuration epoch %0d, expected %0d", e, next_epoch));
      end
      for (int t = 0; t < int'(n_nodes); t++) begin
        logic want;
        want = pending.sync_member(t, n_parts);
        if (tile_valid[t] != want) begin
          fail($sformatf("sync unit tile_valid[%0d] %0b, expected %0b", t, tile_valid[t], want));
        end else if (want && int'(tile_part[t]) != pending.part_of(t, n_parts)) begin
          fail($sformatf("sync unit tile_part[%0d] %0d, expected %0d", t, tile_part[t],
                         pending.part_of(t, n_parts)));
        end
      end
      sync_got = 1'b1;
      sync_switch();
    endfunction

    function void ctrl_sys_cfg(int p, part_cfg_t c, epoch_t e);
      part_cfg_t want;
      if (!busy) begin
        fail($sformatf("system port entry %0d changes (epoch %0d) with no commit running", p, e));
        return;
      end
      if (e != next_epoch) begin
        fail($sformatf("system port configuration epoch %0d, expected %0d", e, next_epoch));
      end
      want      = pending.part[p];
      want.part = PART_W'(p);
      if (c.valid != want.valid || (want.valid && !cfg_equal(c, want))) begin
        fail($sformatf("system port entry %0d differs from the table", p));
      end
      sys_got = 1'b1;
    endfunction

    // Quiesce, clock, isolation and reset may move only on affected tiles
    function void ctrl_tile_event(int tile, string what, logic value);
      if (what == "quiesce" && value) quiesce_seen[tile] = 1'b1;
      if (what == "quiesce") quiesce_level[tile] = value;
      if (what == "reset" && !value) tile_in_reset[tile] = 1'b0;
      if (!busy || !affected[tile]) begin
        fail($sformatf("%s of tile %0d goes to %0b outside a commit that affects it", what, tile,
                       value));
      end
    endfunction

    function void ctrl_clock(int tile, logic enabled);
      ctrl_tile_event(tile, "clock enable", enabled);
      if (!enabled) begin
        for (int p = 0; p < N_PORTS; p++) begin
          if (port_q[tile][p].size() != 0) begin
            fail($sformatf("clock of tile %0d stops with %0d %s requests outstanding", tile,
                           port_q[tile][p].size(), port_name(p)));
          end
        end
      end
      clock_off[tile] = !enabled;
    endfunction

    function void ctrl_tile_reset(int tile);
      if (!busy || (!reset_due[tile] && !(affected[tile] && pending.pwr[tile] == PWR_POWER))) begin
        fail($sformatf("tile %0d put in reset outside a commit that resets or powers it", tile));
      end
      for (int p = 0; p < N_PORTS; p++) begin
        foreach (port_q[tile][p][i]) begin
          fail($sformatf("tile %0d reset with %s outstanding", tile, port_q[tile][p][i].show()));
        end
        port_q[tile][p].delete();
      end
      net_q[tile].delete();
      tile_in_reset[tile] = 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Synchronization unit
    // ------------------------------------------------------------------------
    function void sync_reset();
      sync_valid = MAX_NODES'((64'd1 << n_nodes) - 1);
      prev_valid = sync_valid;
      for (int t = 0; t < MAX_NODES; t++) begin
        sync_part[t]      = 0;
        prev_part[t]      = 0;
        draining[t]       = 1'b0;
        drain_end[t]      = 0;
      end
      switch_time = 0;
      for (int p = 0; p < MAX_PARTITIONS; p++) begin
        for (int b = 0; b < N_BARRIERS; b++) bar_gen[p][b] = 0;
      end
      for (int m = 0; m < MAX_PARTITIONS * N_MBOXES; m++) begin
        mbox_word[m].delete();
        mbox_sender[m].delete();
        mbox_acked[m].delete();
        mbox_rx_flight[m] = 0;
      end
      host_tx_hi   = '0;
      host_rx_hi   = '0;
    endfunction

    function void sync_switch();
      prev_valid  = sync_valid;
      prev_part   = sync_part;
      switch_time = now_cycle;
      for (int t = 0; t < int'(n_nodes); t++) begin
        sync_valid[t] = pending.sync_member(t, n_parts);
        sync_part[t]  = pending.part_of(t, n_parts);
      end
    endfunction

    function void ctrl_draining(int tile, logic value);
      if (value) begin
        ctrl_tile_event(tile, "draining mark", value);
        foreach (port_q[tile][PORT_LSU][i]) begin
          if (port_q[tile][PORT_LSU][i].target == DEST_SYNC) begin
            port_q[tile][PORT_LSU][i].drain_seen = 1'b1;
          end
        end
      end else begin
        drain_end[tile] = now_cycle;
      end
      draining[tile] = value;
    endfunction

    // Offset decode of the synchronization region
    function void sync_decode(jv_ref_txn t);
      int unsigned offset;
      int unsigned reg_offset;
      offset       = int'(t.addr - SYNC_BASE);
      reg_offset   = offset & ~7;
      t.sync_kind  = SYNC_BAD;
      t.sync_index = 0;
      if (reg_offset >= SYNC_BARRIER && reg_offset < SYNC_BARRIER + N_BARRIERS * SYNC_STRIDE
          && (reg_offset - SYNC_BARRIER) % SYNC_STRIDE == 0) begin
        t.sync_kind  = SYNC_BAR;
        t.sync_index = (reg_offset - SYNC_BARRIER) / SYNC_STRIDE;
      end else if (reg_offset >= SYNC_MBOX && reg_offset < SYNC_MBOX + N_MBOXES * SYNC_STRIDE)
      begin
        t.sync_index = (reg_offset - SYNC_MBOX) / SYNC_STRIDE;
        case ((reg_offset - SYNC_MBOX) % SYNC_STRIDE)
          0:                t.sync_kind = SYNC_DATA;
          SYNC_MBOX_STATUS: t.sync_kind = SYNC_STATUS;
          default:          t.sync_kind = SYNC_BAD;
        endcase
      end else if (reg_offset == SYNC_DOORBELL) begin
        t.sync_kind = SYNC_BELL;
      end
    endfunction

    function logic [63:0] store_word(jv_ref_txn t);
      logic [63:0] v;
      int          base;
      base = int'(t.addr[5:0]) & ~7;
      v    = '0;
      for (int i = 0; i < 8; i++) begin
        if (t.wmask[base+i]) v[8*i+:8] = t.wdata[8*(base+i)+:8];
      end
      return v;
    endfunction

    // Request of a tile to the synchronization region, at the NI
    function void sync_request(jv_ref_txn t);
      int p;
      int m;
      sync_decode(t);
      p = sync_part[t.tile];
      t.drain_seen = draining[t.tile] || (drain_end[t.tile] != 0 && now_cycle - drain_end[t.tile] < 16);
      t.sync_err = !sync_valid[t.tile] || t.sync_kind == SYNC_BAD
                   || (t.op == OP_WRITE && (t.sync_kind == SYNC_BAR || t.sync_kind == SYNC_STATUS));
      t.sync_part_at = p;
      n_sync_req++;
      if (t.sync_err) return;
      m = p * N_MBOXES + t.sync_index;
      case (t.sync_kind)
        SYNC_BAR: t.sync_gen = bar_gen[p][t.sync_index];
        SYNC_DATA: begin
          if (t.op == OP_WRITE) begin
            mbox_word[m].push_back(store_word(t));
            mbox_sender[m].push_back(t.tile);
            mbox_acked[m].push_back(1'b0);
          end else begin
            mbox_rx_flight[m]++;
          end
        end
        default: ;
      endcase
    endfunction

    // Words a mailbox surely holds and may hold
    function void mbox_bounds(int m, output int low, output int high);
      low  = -mbox_rx_flight[m];
      high = 0;
      foreach (mbox_word[m][i]) begin
        if (mbox_acked[m][i]) low++;
        high++;
      end
      if (low < 0) low = 0;
      if (high > int'(MBOX_DEPTH)) high = MBOX_DEPTH;
    endfunction

    // Takes the word of a receive: the oldest outstanding word of its sender
    function bit mbox_take(int m, logic [63:0] value, logic [63:0] care, string who);
      for (int i = 0; i < mbox_word[m].size(); i++) begin
        bit older;
        if ((mbox_word[m][i] & care) != (value & care)) continue;
        older = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (mbox_sender[m][j] == mbox_sender[m][i]) older = 1'b1;
        end
        if (older) begin
          fail($sformatf("%s receives %h from mailbox %0d ahead of an older word of sender %0d",
                         who, value, m, mbox_sender[m][i]));
        end
        if (care[63:32] == '0) host_rx_hi = mbox_word[m][i][63:32];
        mbox_word[m].delete(i);
        mbox_sender[m].delete(i);
        mbox_acked[m].delete(i);
        n_mbox_words++;
        return 1;
      end
      fail($sformatf("%s receives %h from mailbox %0d, which was never sent or is taken", who,
                     value, m));
      return 0;
    endfunction

    function void sync_response(jv_ref_txn t, status_e status, logic [FLIT_DATA_W-1:0] data);
      int          m;
      logic [63:0] value;
      int          low;
      int          high;
      m     = t.sync_part_at * N_MBOXES + t.sync_index;
      value = data[63:0];
      if (status == ST_RETRY) begin
        n_sync_retry++;
        if (!t.drain_seen && !draining[t.tile]) begin
          fail($sformatf("%s answered with retry, but the tile was never draining", t.show()));
        end
        if (!t.sync_err && t.sync_kind == SYNC_DATA) begin
          if (t.op == OP_WRITE) begin
            withdraw_send(m, t.tile);
          end else begin
            mbox_rx_flight[m]--;
          end
        end
        return;
      end
      if (t.sync_err) begin
        if (status != ST_ERR) fail($sformatf("%s: status %0d, expected an error", t.show(),
                                             status));
        n_sync_err++;
        return;
      end
      if (status != ST_OK) begin
        fail($sformatf("%s: status %0d, expected done", t.show(), status));
        return;
      end
      if (data[127:64] != data[63:0] && t.op == OP_READ) begin
        fail($sformatf("%s: halves of the load data differ (%h)", t.show(), data));
      end
      case (t.sync_kind)
        SYNC_BAR:    barrier_done(t, value);
        SYNC_DATA: begin
          if (t.op == OP_WRITE) begin
            ack_send(m, t.tile);
          end else begin
            mbox_rx_flight[m]--;
            void'(mbox_take(m, value, '1, $sformatf("tile %0d", t.tile)));
          end
        end
        SYNC_STATUS: begin
          mbox_bounds(m, low, high);
          if (int'(value[7:4]) < low || int'(value[7:4]) > high || value[0] != (value[7:4] == 0)
              || value[1] != (value[7:4] == 4'd8) || value[63:8] != '0) begin
            fail($sformatf("%s: mailbox status %h, count must be %0d to %0d", t.show(), value,
                           low, high));
          end
        end
        default: ;
      endcase
    endfunction

    function void withdraw_send(int m, int tile);
      for (int i = mbox_word[m].size() - 1; i >= 0; i--) begin
        if (mbox_sender[m][i] == tile && !mbox_acked[m][i]) begin
          mbox_word[m].delete(i);
          mbox_sender[m].delete(i);
          mbox_acked[m].delete(i);
          return;
        end
      end
      fail($sformatf("retried send of tile %0d to mailbox %0d was never made or already taken",
                     tile, m));
    endfunction

    // A parked send handed straight to a receiver may be taken before its
    // own answer comes back, so a missing word is fine here
    function void ack_send(int m, int tile);
      foreach (mbox_word[m][i]) begin
        if (mbox_sender[m][i] == tile && !mbox_acked[m][i]) begin
          mbox_acked[m][i] = 1'b1;
          return;
        end
      end
    endfunction

    // A barrier load returns the count of the generation it completed
    function void barrier_done(jv_ref_txn t, logic [63:0] value);
      int p;
      int b;
      int first;
      p = t.sync_part_at;
      b = t.sync_index;
      n_barriers++;
      if (value[63:16] != '0 || (value[15:0] != 16'(t.sync_gen + 1)
                                 && value[15:0] != 16'(t.sync_gen + 2))) begin
        fail($sformatf("%s: barrier %0d of partition %0d returns %h, generation at arrival %0d",
                       t.show(), b, p, value, t.sync_gen));
        return;
      end
      if (value[15:0] == 16'(bar_gen[p][b] + 1)) begin
        // First answer of a generation: every participant must have arrived.
        // The table before the last switch counts only for a generation whose
        // last arrival was sent shortly before that switch.
        if (!all_arrived(p, b, sync_valid, sync_part, 0)
            && !all_arrived(p, b, prev_valid, prev_part, 1)) begin
          fail($sformatf("barrier %0d of partition %0d completes generation %0d before every participant arrived", b, p, bar_gen[p][b] + 1));
        end
        bar_gen[p][b] = bar_gen[p][b] + 1;
        n_generations++;
      end else if (value[15:0] != 16'(bar_gen[p][b])) begin
        fail($sformatf("%s: barrier %0d of partition %0d returns %0d, last generation %0d",
                       t.show(), b, p, value[15:0], bar_gen[p][b]));
      end
    endfunction

    function bit all_arrived(int p, int b, logic [MAX_NODES-1:0] valid, int part[MAX_NODES],
                             bit before_switch);
      longint unsigned last;
      last = 0;
      for (int u = 0; u < int'(n_nodes); u++) begin
        bit found;
        if (!valid[u] || part[u] != p) continue;
        found = 1'b0;
        foreach (port_q[u][PORT_LSU][i]) begin
          jv_ref_txn w;
          w = port_q[u][PORT_LSU][i];
          if (w.target == DEST_SYNC && !w.sync_err && w.sync_kind == SYNC_BAR && w.op == OP_READ
              && w.sync_part_at == p && w.sync_index == b) begin
            found = 1'b1;
            if (w.issue_cycle > last) last = w.issue_cycle;
          end
        end
        if (!found) return 0;
      end
      if (before_switch) begin
        return switch_time != 0 && now_cycle - switch_time < SWITCH_WINDOW
               && last + SWITCH_WINDOW > switch_time;
      end
      return 1;
    endfunction

    // Host mailbox registers
    function bit host_mbox_index(logic [15:0] addr, output int m, output bit status);
      m      = 0;
      status = 1'b0;
      if (addr < HMB_DATA || addr >= HMB_DATA + 16'(8 * N_MBOXES * n_parts)) return 0;
      m      = int'((addr - HMB_DATA) >> 3);
      status = addr[2];
      return 1;
    endfunction

    function void host_mbox_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                                  logic [1:0] resp);
      int          m;
      bit          status;
      int          low;
      int          high;
      logic [31:0] low_half;
      if ({addr[15:2], 2'b00} == HMB_TX_HI) begin
        for (int b = 0; b < 4; b++) if (strb[b]) host_tx_hi[8*b+:8] = data[8*b+:8];
        if (resp != AXI_OKAY) fail($sformatf("MBOX_TX_HI write answered %0d", resp));
        return;
      end
      if (!host_mbox_index(addr, m, status) || status) return;
      mbox_bounds(m, low, high);
      low_half = '0;
      for (int b = 0; b < 4; b++) if (strb[b]) low_half[8*b+:8] = data[8*b+:8];
      if (resp == AXI_OKAY) begin
        if (low >= int'(MBOX_DEPTH)) fail($sformatf("host send to full mailbox %0d accepted", m));
        mbox_word[m].push_back({host_tx_hi, low_half});
        mbox_sender[m].push_back(HOST_SENDER);
        mbox_acked[m].push_back(1'b1);
        n_host_mbox++;
      end else if (high < int'(MBOX_DEPTH)) begin
        fail($sformatf("host send to mailbox %0d refused with at most %0d words held", m, high));
      end
    endfunction

    function void host_mbox_read(logic [15:0] addr, logic [31:0] data, logic [1:0] resp);
      int m;
      bit status;
      int low;
      int high;
      if ({addr[15:2], 2'b00} == HMB_TX_HI || {addr[15:2], 2'b00} == HMB_RX_HI) begin
        if (resp != AXI_OKAY) fail($sformatf("read of %h answered %0d", addr, resp));
        if (addr[2] == 1'b0 && data != host_tx_hi) begin
          fail($sformatf("MBOX_TX_HI reads %h, expected %h", data, host_tx_hi));
        end
        if (addr[2] == 1'b1 && data != host_rx_hi) begin
          fail($sformatf("MBOX_RX_HI reads %h, expected %h", data, host_rx_hi));
        end
        return;
      end
      if (!host_mbox_index(addr, m, status)) return;
      mbox_bounds(m, low, high);
      if (status) begin
        if (resp != AXI_OKAY || int'(data[7:4]) < low || int'(data[7:4]) > high
            || data[0] != (data[7:4] == 0) || data[1] != (data[7:4] == 4'd8)) begin
          fail($sformatf("host MBOX_STATUS %0d reads %h (resp %0d), count must be %0d to %0d",
                         m, data, resp, low, high));
        end
        return;
      end
      if (resp == AXI_OKAY) begin
        if (high == 0) fail($sformatf("host receive from empty mailbox %0d answered OKAY", m));
        else void'(mbox_take(m, {32'd0, data}, 64'h0000_0000_FFFF_FFFF, "host"));
        n_host_mbox++;
      end else begin
        if (low > 0) fail($sformatf("host receive from mailbox %0d refused with %0d words held",
                                    m, low));
        if (data != 0) fail("refused host receive returns data");
      end
    endfunction

    // Every word sent has been received
    function void mbox_expect_empty();
      for (int m = 0; m < MAX_PARTITIONS * N_MBOXES; m++) begin
        foreach (mbox_word[m][i]) begin
          fail($sformatf("word %h of sender %0d left in mailbox %0d", mbox_word[m][i],
                         mbox_sender[m][i], m));
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // End of test
    // ------------------------------------------------------------------------
    // ------------------------------------------------------------------------
    // DMA against tile order on DRAM words
    // ------------------------------------------------------------------------
    // Checked for tile requests taken after a transfer's START was answered:
    // a read of a word the transfer writes returns the transfer's data or a
    // later version, a tile write reaches DRAM only after the transfer's own
    // write of the word, and a transfer that reads the word never returns
    // the tile's write. Earlier tile requests are held to the version rule
    // of check_dram_chunk alone, since their order against the transfer is
    // decided at the system port.
    function void dma_order_start(int channel, bit to_dram, longint axi_addr, int unsigned words);
      jv_ref_dma_xfer x;
      x = new();
      x.serial     = dma_serial++;
      x.to_dram    = to_dram;
      x.first_word = axi_addr >> WORD_OFS_W;
      x.words      = words;
      x.start      = now_cycle;
      for (longint w = x.first_word; w < x.first_word + longint'(words); w++) begin
        x.version_at_start[w] = dram_hist_data.exists(w) ? dram_hist_data[w].size() : 0;
      end
      dma_xfer[channel] = x;
    endfunction

    // Reads answered before the transfer wrote their word stay open until
    // its end, when they fail unless an error stopped the transfer
    function void dma_order_end(int channel);
      jv_ref_dma_xfer x;
      x = dma_xfer[channel];
      if (x == null) return;
      if (!x.error) begin
        foreach (x.deferred[i]) begin
          fail($sformatf("DMA %0d transfer %0d: %s taken after the start was answered before the transfer wrote its word",
                         channel, x.serial, x.deferred[i].show()));
        end
      end
      dma_xfer[channel] = null;
    endfunction

    function void dma_order_request(jv_ref_txn t);
      longint word;
      word = longint'(t.net_addr) >> WORD_OFS_W;
      foreach (dma_xfer[c]) begin
        if (dma_xfer[c] != null && now_cycle > dma_xfer[c].start && dma_xfer[c].covers(word)) begin
          if (t.op == OP_READ) begin
            if (dma_xfer[c].to_dram) t.after_xfer.push_back(dma_xfer[c]);
          end else begin
            dma_xfer[c].add_late(word, t.wdata, t.wmask);
            n_order_late++;
          end
        end
      end
    endfunction

    function bit word_matches(word_t a, word_t b, wmask_t mask);
      for (int i = 0; i < WORD_BYTES; i++) begin
        if (mask[i] && a[8*i+:8] !== b[8*i+:8]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Version index of word at or after from whose known bytes hold data
    function int find_version(longint word, int from, word_t data);
      if (!dram_hist_data.exists(word)) return -1;
      for (int v = (from < 0) ? 0 : from; v < dram_hist_data[word].size(); v++) begin
        if (dram_hist_known[word][v] != '0
            && word_matches(dram_hist_data[word][v], data, dram_hist_known[word][v])) begin
          return v;
        end
      end
      return -1;
    endfunction

    function void dma_order_read(string where, jv_ref_txn t, int chunk,
                                 logic [FLIT_DATA_W-1:0] data);
      longint word;
      wmask_t want;
      int     first;
      bit     match;
      word = longint'(t.net_addr) >> WORD_OFS_W;
      want = access_mask(t.addr[5:0], t.size);
      foreach (t.after_xfer[k]) begin
        jv_ref_dma_xfer x;
        x = t.after_xfer[k];
        if (x.halves.exists(word) && x.halves[word] == 2'b11) begin
          first = find_version(word, x.version_at_start[word], x.data[word]);
          if (first < 0) begin
            fail($sformatf("%s for %s: DMA transfer %0d data of AXI word %h not found in DRAM", where,
                           t.show(), x.serial, word << WORD_OFS_W));
            continue;
          end
          if (first < t.dram_version - 1) first = t.dram_version - 1;
          match = 1'b0;
          for (int v = first; v < dram_hist_data[word].size(); v++) begin
            bit ok;
            ok = 1'b1;
            for (int i = 0; i < 16; i++) begin
              int b;
              b = 16 * chunk + i;
              if (want[b] && dram_hist_known[word][v][b]
                  && dram_hist_data[word][v][8*b+:8] !== data[8*i+:8]) begin
                ok = 1'b0;
              end
            end
            match |= ok;
          end
          n_order_reads++;
          if (!match) begin
            fail($sformatf("%s for %s: data %h is older than DMA transfer %0d, which it follows",
                           where, t.show(), data, x.serial));
          end
        end else if (!x.error) begin
          x.deferred.push_back(t);
        end
      end
    endfunction

    // One 32-byte beat of a DMA burst on R (to_dram clear) or W
    function void dma_order_beat(int channel, bit write, longint axi_addr,
                                 logic [AXI_DW-1:0] data, bit error);
      jv_ref_dma_xfer x;
      longint word;
      int     half;
      x = dma_xfer[channel];
      if (x == null) return;
      if (error) begin
        x.error = 1'b1;
        return;
      end
      if (write != x.to_dram) begin
        fail($sformatf("DMA %0d: %s beat at %h against the direction of transfer %0d", channel,
                       write ? "W" : "R", axi_addr, x.serial));
        return;
      end
      word = axi_addr >> WORD_OFS_W;
      half = int'(axi_addr[5]);
      if (!x.covers(word)) return;
      if (!x.halves.exists(word)) begin
        x.halves[word] = 2'b00;
        x.data[word]   = '0;
      end
      x.data[word][256*half+:256] = data;
      x.halves[word][half]        = 1'b1;
      if (x.halves[word] != 2'b11) return;
      n_order_words++;

      // A later tile write must not be in DRAM ahead of the transfer's write
      if (write && x.late_data.exists(word) && dram_hist_data.exists(word)) begin
        foreach (x.late_data[word][i]) begin
          for (int v = x.version_at_start[word]; v < dram_hist_data[word].size(); v++) begin
            if ((dram_hist_known[word][v] & x.late_mask[word][i]) == x.late_mask[word][i]
                && word_matches(dram_hist_data[word][v], x.late_data[word][i],
                                x.late_mask[word][i])) begin
              fail($sformatf("DMA %0d transfer %0d: a tile write of AXI word %h taken after the start reached DRAM before the transfer's write",
                             channel, x.serial, word << WORD_OFS_W));
              break;
            end
          end
        end
      end

      // A transfer's read sees the word as it was at its start or later,
      // never a tile write taken after the start
      if (!write) begin
        if (dram_hist_data.exists(word) && x.version_at_start[word] > 0
            && find_version(word, x.version_at_start[word] - 1, x.data[word]) < 0) begin
          fail($sformatf("DMA %0d transfer %0d read AXI word %h as %h, which no version since its start holds",
                         channel, x.serial, word << WORD_OFS_W, x.data[word]));
        end
        if (x.late_data.exists(word)) begin
          foreach (x.late_data[word][i]) begin
            if (word_matches(x.data[word], x.late_data[word][i], x.late_mask[word][i])) begin
              fail($sformatf("DMA %0d transfer %0d read a tile write of AXI word %h taken after its start",
                             channel, x.serial, word << WORD_OFS_W));
            end
          end
        end
      end
    endfunction

    function void final_check();
      int unsigned pending;
      pending = 0;
      for (int n = 0; n < MAX_NODES; n++) begin
        for (int p = 0; p < N_PORTS; p++) begin
          foreach (port_q[n][p][i]) begin
            fail($sformatf("unanswered at the end: %s", port_q[n][p][i].show()));
            pending++;
          end
        end
      end
      foreach (expect_rsp[key]) begin
        fail($sformatf("bank never answered: %s", expect_rsp[key].show()));
        pending++;
      end
      $display("jv_ref: %0d requester requests, %0d responses, %0d bank requests, %0d bank",
               n_tile_req, n_tile_rsp, n_bank_req, n_bank_rsp);
      $display("jv_ref: responses, %0d local errors, %0d DRAM (%0d data checks), SC %0d/%0d",
               n_local_err, n_dram, n_dram_data_checks, n_sc_ok, n_sc_fail);
      $display("jv_ref: %0d ownership errors, %0d other sources, %0d errors", n_owner_err,
               n_foreign, errors);
      if (n_order_words != 0) begin
        $display("jv_ref: DMA order, %0d transfer words, %0d later tile reads, %0d later tile writes",
                 n_order_words, n_order_reads, n_order_late);
      end
      if (sequence_busy()) begin
        fail($sformatf("%0d commit results still outstanding at the end", outcomes.size()));
      end
      $display("jv_ref: %0d commits accepted, results OK %0d INVALID %0d BUSY %0d DRAIN %0d PWR %0d GATE %0d ABORTED %0d, %0d configurations checked, epoch %0d",
               n_commits, n_results[0], n_results[1], n_results[2], n_results[3], n_results[4],
               n_results[5], n_results[6], n_cfg_checked, epoch);
      $display("jv_ref: %0d sync requests, %0d retried, %0d errors, %0d barrier answers, %0d generations, %0d mailbox words received, %0d host mailbox accesses",
               n_sync_req, n_sync_retry, n_sync_err, n_barriers, n_generations, n_mbox_words,
               n_host_mbox);
      if (errors != 0) begin
        $error("jv_ref: final check failed with %0d errors", errors);
      end
    endfunction

  endclass

endpackage
