// ============================================================================
// jv_ref_pkg.sv : Transaction-level reference model of the array
// ============================================================================
//
// Use
//   Compile with dv/model/model.f after the design. Instantiate the hook in
//   the testbench module that holds the array instance, which must be named
//   dut (the hook reaches dut.g_node[n].u_node.bank_req, bank_rsp and
//   u_tile.icache_mem, lsu_mem, vlsu_mem by upward name resolution):
//
//     jv_ref_array_hook #(
//         .MESH_COLS(4),
//         .MESH_ROWS(4)
//     ) u_ref (
//         .clk_i (clk),
//         .rst_ni(rst_n)
//     );
//
//   and at the end of the test, before printing TEST PASSED:
//
//     jv_ref_pkg::jv_ref_model::get().final_check();
//
//   final_check() fails the run ($error) if any request is unanswered, any
//   prediction is unmatched or any check failed on the way.
//
// Model API (all through jv_ref_model::get())
//   set_tile_cfg(tile, cfg)          tile configuration in use (partition,
//                                    banks, DRAM window)
//   set_bank_owner(bank, own, part)  bank owner; a change clears reservations
//   dram_preload(axi, data, strb)    DRAM content known to the testbench
//   dram_write(axi, data, strb)      report a write performed by the DRAM
//                                    model; enables data checks of DRAM reads
//   dram_error_range(lo, hi)         AXI bytes [lo, hi) answer SLVERR/DECERR
//   smem_write(bank, row, data, m)   declare shared-memory bytes (backdoor)
//   smem_read(bank, row, d, known)   model word and its known-byte mask
//   smem_locate(tile, addr, b, r)    bank node and row of a shared address
//   check_word(bank, row, actual)    compare a word on its known bytes
//   dump_memory(file)                write every known word to a file
//   final_check()                    end-of-test check and summary
//
// The model keeps the reset table until told otherwise. A testbench that
// commits new partitions connects jv_ref_cfg_mon to the tile and bank
// configuration sidebands, or calls set_tile_cfg and set_bank_owner itself.
// The hook resets the model's control state while rst_ni is low.
//
// Unwritten shared-memory and DRAM bytes are unknown and never compared.
// ============================================================================

package jv_ref_pkg;

  import jv_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int unsigned PORT_ICACHE = 0;
  localparam int unsigned PORT_LSU    = 1;
  localparam int unsigned PORT_VLSU   = 2;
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

    // Outstanding requests per requester and per tile in acceptance order
    jv_ref_txn   port_q[MAX_NODES][N_PORTS][$];
    jv_ref_txn   net_q[MAX_NODES][$];

    // Predictions waiting for their bank response, keyed by destination and tag
    jv_ref_rsp   expect_rsp[int];
    int          expect_bank[int];
    jv_ref_txn   pending_link[int];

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
      for (int b = 0; b < MAX_NODES; b++) begin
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

    function void dram_error_range(longint lo, longint hi);
      err_lo.push_back(lo);
      err_hi.push_back(hi);
    endfunction

    function bit dram_is_error(longint axi_addr);
      foreach (err_lo[i]) begin
        if (axi_addr >= err_lo[i] && axi_addr < err_hi[i]) begin
          return 1;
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
          t.rsp.status = dram_is_error(longint'(t.net_addr)) ? ST_ERR : ST_OK;
          t.rsp.flits  = (t.rsp.status == ST_OK) ? int'(rsp_flits(op, size)) : 1;
          t.rsp.beat   = 2'd0;
          t.rsp.beat_checked = (t.rsp.status == ST_OK && op == OP_READ && size <= SZ_16);
          t.rsp.compare = '0;
          t.dram_version = dram_version(longint'(t.net_addr));
          n_dram++;
        end
        default: begin
          t.rsp        = new();
          t.rsp.what   = "sync";
          t.rsp.flits  = 1;
          t.rsp.beat_checked = 1'b0;
          t.rsp.compare = '0;
        end
      endcase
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

      if (t.target == DEST_SYNC) begin
        if (!last) begin
          fail($sformatf("%s for %s: sync response has more than one beat", where, t.show()));
        end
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
    // End of test
    // ------------------------------------------------------------------------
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
      if (errors != 0) begin
        $error("jv_ref: final check failed with %0d errors", errors);
      end
    endfunction

  endclass

endpackage
