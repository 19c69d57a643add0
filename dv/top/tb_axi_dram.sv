// ============================================================================
// tb_axi_dram.sv : AXI4 subordinate model with sparse DRAM
// ============================================================================

module tb_axi_dram
  import jv_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING = 16,
    parameter int unsigned IMAGE_BYTES     = 1024 * 1024
) (
    input  logic                  clk,
    input  logic                  rst_ni,
    input  logic                  check_en,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [  AXI_AW-1:0]   awaddr,
    input  logic [           7:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [  AXI_DW-1:0]   wdata,
    input  logic [AXI_DW/8-1:0]   wstrb,
    input  logic                  wlast,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [  AXI_AW-1:0]   araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [  AXI_DW-1:0]   rdata,
    output logic [           1:0] rresp,
    output logic                  rlast
);

  localparam int unsigned BEAT_BYTES = AXI_DW / 8;
  localparam logic [AXI_AW-1:0] TOHOST_AXI = 40'h0_0FFF_F000;
  localparam int unsigned MAX_HARTS = 16;

  typedef logic [AXI_DW-1:0] beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_AW-1:0]   addr;
    int unsigned         len;
    longint unsigned     due;
    logic [1:0]          resp;
  } txn_t;

  // ==========================================================================
  // Memory and settings
  // ==========================================================================
  beat_t           mem           [longint unsigned];
  logic [AXI_AW-1:0] err_lo      [$];
  logic [AXI_AW-1:0] err_hi      [$];
  logic [1:0]      err_resp      [$];
  bit              err_once      [$];
  bit              err_spent     [$];

  int unsigned     ready_pct;
  int unsigned     rvalid_pct;
  int unsigned     lat_min;
  int unsigned     lat_max;
  bit              reorder;

  // End-of-test words and traffic counters
  logic [63:0]     tohost        [MAX_HARTS];
  bit              tohost_seen   [MAX_HARTS];
  int unsigned     n_reads;
  int unsigned     n_writes;
  int unsigned     n_errors;
  int unsigned     n_violations;

  // ==========================================================================
  // Transaction state
  // ==========================================================================
  txn_t            aw_q          [$];
  txn_t            b_q           [$];
  txn_t            ar_q          [$];
  txn_t            wr_out        [$];
  txn_t            r_cur;
  bit              r_busy;
  int unsigned     r_beat;
  int unsigned     w_beat;
  longint unsigned cycle;

  // Previous cycle values for the stability checks
  logic            awvalid_q, awready_q, wvalid_q, wready_q, arvalid_q, arready_q;
  logic [AXI_ID_W+AXI_AW+8+3+2+4+3-1:0] aw_pl_q, ar_pl_q;
  logic [AXI_DW+AXI_DW/8:0] w_pl_q;
  logic            rst_q;

  initial begin
    if (!$value$plusargs("axi_ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("axi_rvalid_pct=%d", rvalid_pct)) rvalid_pct = 80;
    if (!$value$plusargs("axi_lat_min=%d", lat_min)) lat_min = 2;
    if (!$value$plusargs("axi_lat_max=%d", lat_max)) lat_max = 24;
    reorder = !$test$plusargs("axi_in_order");
    n_reads      = 0;
    n_writes     = 0;
    n_errors     = 0;
    n_violations = 0;
    clear_tohost();
  end

  // ==========================================================================
  // Tasks for the testbench
  // ==========================================================================
  function automatic void clear_tohost();
    for (int h = 0; h < MAX_HARTS; h++) begin
      tohost[h]      = '0;
      tohost_seen[h] = 1'b0;
    end
  endfunction

  function automatic void add_error_range(logic [AXI_AW-1:0] lo, logic [AXI_AW-1:0] hi,
                                          logic [1:0] resp, bit once = 1'b0);
    err_lo.push_back(lo);
    err_hi.push_back(hi);
    err_resp.push_back(resp);
    err_once.push_back(once);
    err_spent.push_back(1'b0);
    jv_ref_pkg::jv_ref_model::get().dram_error_range(longint'(lo), longint'(hi), once);
  endfunction

  // A range added with once set fails the first read burst that touches it
  // and nothing after, and writes to it always succeed
  function automatic logic [1:0] resp_of(logic [AXI_AW-1:0] addr, int unsigned len, bit read);
    logic [AXI_AW-1:0] last;
    last = addr + AXI_AW'((len + 1) * BEAT_BYTES);
    foreach (err_lo[i]) begin
      if (addr < err_hi[i] && last > err_lo[i]) begin
        if (!err_once[i]) return err_resp[i];
        if (read && !err_spent[i]) begin
          err_spent[i] = 1'b1;
          return err_resp[i];
        end
      end
    end
    return AXI_OKAY;
  endfunction

  function automatic int unsigned once_ranges_spent();
    int unsigned count;
    count = 0;
    foreach (err_lo[i]) if (err_once[i] && err_spent[i]) count++;
    return count;
  endfunction

  function automatic beat_t read_beat(logic [AXI_AW-1:0] addr);
    longint unsigned key;
    key = longint'(addr) >> DRAM_LOG2_W;
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  function automatic void write_beat(logic [AXI_AW-1:0] addr, beat_t data,
                                     logic [BEAT_BYTES-1:0] strb, bit backdoor);
    longint unsigned key;
    beat_t           old;
    key = longint'(addr) >> DRAM_LOG2_W;
    old = mem.exists(key) ? mem[key] : '0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (strb[i]) old[8*i+:8] = data[8*i+:8];
    end
    mem[key] = old;
    if (backdoor) begin
      jv_ref_pkg::jv_ref_model::get().dram_preload(longint'(key) << DRAM_LOG2_W, data, strb);
    end else begin
      jv_ref_pkg::jv_ref_model::get().dram_write(longint'(key) << DRAM_LOG2_W, data, strb);
      watch_tohost(key, strb);
    end
  endfunction

  // Exit words of every hart, one doubleword each
  function automatic void watch_tohost(longint unsigned key, logic [BEAT_BYTES-1:0] strb);
    longint unsigned base;
    base = longint'(TOHOST_AXI) >> DRAM_LOG2_W;
    for (int h = 0; h < MAX_HARTS; h++) begin
      if (key == base + longint'(h / 4) && strb[8*(h%4)+:8] != '0) begin
        tohost[h]      = mem[key][64*(h%4)+:64];
        tohost_seen[h] = 1'b1;
      end
    end
  endfunction

  function automatic void poke64(logic [AXI_AW-1:0] addr, logic [63:0] value);
    beat_t                 data;
    logic [BEAT_BYTES-1:0] strb;
    data = '0;
    strb = '0;
    data[64*addr[4:3]+:64] = value;
    strb[8*addr[4:3]+:8]   = '1;
    write_beat(addr, data, strb, 1'b1);
  endfunction

  function automatic logic [63:0] peek64(logic [AXI_AW-1:0] addr);
    beat_t data;
    data = read_beat(addr);
    return data[64*addr[4:3]+:64];
  endfunction

  // Program image as written by objcopy -O verilog at AXI addresses
  task automatic load_hex(string file_name);
    logic [7:0]            image[IMAGE_BYTES];
    beat_t                 data;
    int                    fd;
    int unsigned           loaded;
    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      $fatal(1, "tb_axi_dram: cannot open program %s", file_name);
    end
    $fclose(fd);
    foreach (image[i]) image[i] = 8'h00;
    $readmemh(file_name, image);
    loaded = 0;
    for (int unsigned b = 0; b < IMAGE_BYTES / BEAT_BYTES; b++) begin
      for (int i = 0; i < BEAT_BYTES; i++) data[8*i+:8] = image[b*BEAT_BYTES+i];
      if (data != '0) begin
        write_beat(AXI_AW'(b * BEAT_BYTES), data, '1, 1'b1);
        loaded++;
      end
    end
    $display("tb_axi_dram: %0d beats loaded from %s", loaded, file_name);
  endtask

  function automatic int unsigned latency();
    return lat_min + $urandom_range(lat_max - lat_min);
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic bit overlap(logic [AXI_AW-1:0] a, int unsigned alen, logic [AXI_AW-1:0] b,
                                 int unsigned blen);
    logic [AXI_AW-1:0] a_lo, a_hi, b_lo, b_hi;
    a_lo = a >> WORD_OFS_W;
    a_hi = (a + AXI_AW'((alen + 1) * BEAT_BYTES) - 1) >> WORD_OFS_W;
    b_lo = b >> WORD_OFS_W;
    b_hi = (b + AXI_AW'((blen + 1) * BEAT_BYTES) - 1) >> WORD_OFS_W;
    return a_lo <= b_hi && b_lo <= a_hi;
  endfunction

  function automatic void violation(string msg);
    n_violations++;
    $error("tb_axi_dram: %s", msg);
  endfunction

  // Rules every address transfer follows
  function automatic void check_addr(string ch, logic [AXI_AW-1:0] addr, logic [7:0] len,
                                     logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                     logic [2:0] prot);
    if (size != 3'b101) violation($sformatf("%s size %0d", ch, size));
    if (burst != 2'b01) violation($sformatf("%s burst %0d", ch, burst));
    if (cache != 4'b0011) violation($sformatf("%s cache %0h", ch, cache));
    if (prot != 3'b000) violation($sformatf("%s prot %0h", ch, prot));
    if (addr[4:0] != '0) violation($sformatf("%s address %h not 32-byte aligned", ch, addr));
    if (len > 8'd15) violation($sformatf("%s len %0d above 15", ch, len));
    if ({1'b0, addr[11:0]} + 13'((len + 1) * BEAT_BYTES) > 13'h1000) begin
      violation($sformatf("%s burst at %h len %0d crosses 4 KiB", ch, addr, len));
    end
  endfunction

  // Oldest entry of its ID whose latency has passed, picked at random
  function automatic int pick(ref txn_t q[$]);
    int candidates[$];
    foreach (q[i]) begin
      bit older;
      older = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (q[j].id == q[i].id) older = 1'b1;
      end
      if (!older && q[i].due <= cycle) begin
        candidates.push_back(i);
        if (!reorder) break;
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  // ==========================================================================
  // Channel process
  // ==========================================================================
  always @(posedge clk) begin
    cycle++;
    if (!rst_ni) begin
      aw_q.delete();
      b_q.delete();
      ar_q.delete();
      wr_out.delete();
      r_busy  <= 1'b0;
      r_busy   = 1'b0;
      w_beat   = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
    end else begin
      // Stability of what the manager drives
      if (check_en && rst_q) begin
        if (awvalid_q && !awready_q) begin
          if (!awvalid) violation("awvalid dropped before awready");
          else if ({awid, awaddr, awlen, awsize, awburst, awcache, awprot} != aw_pl_q)
            violation("AW payload changed while stalled");
        end
        if (arvalid_q && !arready_q) begin
          if (!arvalid) violation("arvalid dropped before arready");
          else if ({arid, araddr, arlen, arsize, arburst, arcache, arprot} != ar_pl_q)
            violation("AR payload changed while stalled");
        end
        if (wvalid_q && !wready_q) begin
          if (!wvalid) violation("wvalid dropped before wready");
          else if ({wdata, wstrb, wlast} != w_pl_q) violation("W payload changed while stalled");
        end
        if (!rready) violation("rready low outside reset");
        if (!bready) violation("bready low outside reset");
      end

      // Write address
      if (awvalid && awready) begin
        txn_t t;
        check_addr("AW", awaddr, awlen, awsize, awburst, awcache, awprot);
        foreach (ar_q[i]) begin
          if (overlap(awaddr, awlen, ar_q[i].addr, ar_q[i].len))
            violation($sformatf("write %h issued with overlapping read %h outstanding", awaddr,
                                ar_q[i].addr));
        end
        if (r_busy && overlap(awaddr, awlen, r_cur.addr, r_cur.len))
          violation($sformatf("write %h issued during overlapping read %h", awaddr, r_cur.addr));
        foreach (wr_out[i]) begin
          if (overlap(awaddr, awlen, wr_out[i].addr, wr_out[i].len))
            violation($sformatf("write %h issued with overlapping write %h outstanding", awaddr,
                                wr_out[i].addr));
        end
        t.id   = awid;
        t.addr = awaddr;
        t.len  = awlen;
        t.due  = 0;
        t.resp = resp_of(awaddr, awlen, 1'b0);
        aw_q.push_back(t);
        wr_out.push_back(t);
      end

      // Write data, in AW order
      if (wvalid && !(aw_q.size() > 0 || awvalid) && check_en) begin
        violation("wvalid before its AW transfer");
      end
      if (wvalid && wready) begin
        if (aw_q.size() == 0) begin
          violation("W beat without an accepted AW");
        end else begin
          txn_t t;
          t = aw_q[0];
          if (wlast != (w_beat == t.len)) begin
            violation($sformatf("wlast %0b on beat %0d of %0d", wlast, w_beat, t.len + 1));
          end
          if (t.resp == AXI_OKAY) begin
            write_beat(t.addr + AXI_AW'(w_beat * BEAT_BYTES), wdata, wstrb, 1'b0);
          end
          if (w_beat == t.len) begin
            w_beat = 0;
            void'(aw_q.pop_front());
            t.due = cycle + latency();
            b_q.push_back(t);
            n_writes++;
          end else begin
            w_beat++;
          end
        end
      end

      // Write response
      if (bvalid && bready) begin
        foreach (wr_out[i]) begin
          if (wr_out[i].id == bid) begin
            wr_out.delete(i);
            break;
          end
        end
      end
      if (!bvalid || bready) begin
        int k;
        k = chance(rvalid_pct) ? pick(b_q) : -1;
        if (k >= 0) begin
          bvalid <= 1'b1;
          bid    <= b_q[k].id;
          bresp  <= b_q[k].resp;
          if (b_q[k].resp != AXI_OKAY) n_errors++;
          b_q.delete(k);
        end else begin
          bvalid <= 1'b0;
        end
      end

      // Read address
      if (arvalid && arready) begin
        txn_t t;
        check_addr("AR", araddr, arlen, arsize, arburst, arcache, arprot);
        foreach (wr_out[i]) begin
          if (overlap(araddr, arlen, wr_out[i].addr, wr_out[i].len))
            violation($sformatf("read %h issued with overlapping write %h outstanding", araddr,
                                wr_out[i].addr));
        end
        t.id   = arid;
        t.addr = araddr;
        t.len  = arlen;
        t.due  = cycle + latency();
        t.resp = resp_of(araddr, arlen, 1'b1);
        ar_q.push_back(t);
        n_reads++;
      end

      // Read data, one burst at a time
      if (rvalid && rready) begin
        if (rlast) r_busy = 1'b0;
        else r_beat++;
      end
      if (!r_busy) begin
        int k;
        k = pick(ar_q);
        if (k >= 0) begin
          r_cur  = ar_q[k];
          r_busy = 1'b1;
          r_beat = 0;
          if (r_cur.resp != AXI_OKAY) n_errors++;
          ar_q.delete(k);
        end
      end
      if ((!rvalid || rready) && r_busy && chance(rvalid_pct)) begin
        rvalid <= 1'b1;
        rid    <= r_cur.id;
        rdata  <= read_beat(r_cur.addr + AXI_AW'(r_beat * BEAT_BYTES));
        rresp  <= r_cur.resp;
        rlast  <= (r_beat == r_cur.len);
      end else if (rvalid && rready) begin
        rvalid <= 1'b0;
        rlast  <= 1'b0;
      end

      // Outstanding limit
      if (check_en && ar_q.size() + wr_out.size() + int'(r_busy) > MAX_OUTSTANDING) begin
        violation($sformatf("%0d transactions outstanding", ar_q.size() + wr_out.size() +
                                                             int'(r_busy)));
      end

      // Ready for the next cycle
      // W is accepted only behind an accepted AW, which AXI allows
      awready <= chance(ready_pct);
      wready  <= chance(ready_pct) && aw_q.size() > 0;
      arready <= chance(ready_pct);
    end

    rst_q     <= rst_ni;
    awvalid_q <= awvalid;
    awready_q <= awready;
    wvalid_q  <= wvalid;
    wready_q  <= wready;
    arvalid_q <= arvalid;
    arready_q <= arready;
    aw_pl_q   <= {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
    ar_pl_q   <= {arid, araddr, arlen, arsize, arburst, arcache, arprot};
    w_pl_q    <= {wdata, wstrb, wlast};
  end

endmodule
