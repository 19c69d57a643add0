// ============================================================================
// tb_vlsu.sv : Unit testbench for the vector load-store unit
// ============================================================================

module tb_vlsu;

  import jv_pkg::*;
  import jv_vec_pkg::*;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  localparam int unsigned TCM_SIZE = 65536;
  localparam int unsigned BATCHES = 400;
  localparam int unsigned BATCH_TIMEOUT = 20000;
  localparam int unsigned NI_QUEUE = 20;
  localparam int unsigned FIXED_LATENCY = 60;
  localparam int unsigned STORE_LATENCY = 200;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  jv_vmem_if vmem ();
  jv_vrf_if #(.DATA_W(VLEN)) vrf_ld ();
  jv_vrf_if #(.DATA_W(VLEN)) vrf_st ();
  jv_vrf_if #(.DATA_W(VLEN)) vrf_ix ();
  jv_mem_if #(.DATA_W(512)) mem ();
  jv_tcm_if #(.DATA_W(VLEN)) tcm_vector ();
  jv_tcm_if #(.DATA_W(64)) tcm_scalar ();

  logic      [VLEN-1:0]       vrf           [N_VREGS];
  logic      [     7:0]       pmp_cfg       [      8];
  logic      [    53:0]       pmp_addr      [      8];
  logic      [     7:0][ 7:0] pmp_cfg_flat;
  logic      [     7:0][53:0] pmp_addr_flat;
  part_cfg_t                  cfg;

  always_comb begin
    for (int e = 0; e < 8; e++) begin
      pmp_cfg_flat[e]  = pmp_cfg[e];
      pmp_addr_flat[e] = pmp_addr[e];
    end
  end

  jv_vlsu u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .vmem      (vmem),
      .vrf_ld    (vrf_ld),
      .vrf_st    (vrf_st),
      .vrf_ix    (vrf_ix),
      .v0_i      (vrf[0]),
      .mem       (mem),
      .tcm       (tcm_vector),
      .pmp_cfg_i (pmp_cfg_flat),
      .pmp_addr_i(pmp_addr_flat),
      .priv_m_i  (1'b1),
      .cfg_i     (cfg)
  );

  jv_tcm u_tcm (
      .clk_i (clk),
      .rst_ni(rst_n),
      .scalar(tcm_scalar),
      .vector(tcm_vector)
  );

  // ==========================================================================
  // Run state
  // ==========================================================================
  string           test_name;
  int unsigned     seed;
  int              grant_pct;
  int              ready_pct;
  int              rsp_pct;
  int              tcm_busy_pct;
  bit              fixed_latency;
  bit              slow_stores;
  bit              background;
  int              errors;
  int              cycle;
  int              bus_errors;
  int              bus_load_errors;
  int              bus_store_errors;
  int              bus_more_errors;
  longint unsigned error_low;
  longint unsigned error_high;

  function automatic void fail(string text);
    $display("ERROR %0t: %s", $time, text);
    errors++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Memory contents before any store
  function automatic byte unsigned pattern(longint unsigned address);
    return byte'(address[7:0] ^ (address[15:8] * 3) ^ 8'h5A ^ address[31:24]);
  endfunction

  // ==========================================================================
  // VRF and grants
  // ==========================================================================
  logic grant_lw;
  logic grant_sr;
  logic grant_ix;

  always @(negedge clk) begin
    grant_lw = ($urandom % 100) < grant_pct;
    grant_sr = ($urandom % 100) < grant_pct;
    grant_ix = ($urandom % 100) < grant_pct;
  end

  // Load write and index grants leave flip-flops and answer the name of the
  // cycle before. A refused write is asked for again from the copy of its
  // name, and writes of a load the sequencer no longer tracks are always
  // granted.
  logic              lw_gnt_q;
  logic              ix_gnt_q;
  logic              lw_named_q;
  logic              lw_light_q;
  logic [ VID_W-1:0] lw_named_id_q;
  logic [VREG_W-1:0] lw_named_reg_q;
  logic              lw_wait;
  logic              lw_name;
  logic              lw_light;
  logic [ VID_W-1:0] lw_name_id;
  logic [VREG_W-1:0] lw_name_reg;

  assign lw_wait     = lw_named_q && !lw_gnt_q;
  assign lw_name     = lw_wait || vmem.lw_req;
  assign lw_light    = lw_wait ? lw_light_q : vmem.lw_light;
  assign lw_name_id  = lw_wait ? lw_named_id_q : vmem.lw_id;
  assign lw_name_reg = lw_wait ? lw_named_reg_q : vmem.lw_reg;

  always @(posedge clk) begin
    lw_gnt_q       <= rst_n && lw_name && (lw_light || grant_lw);
    lw_named_q     <= rst_n && lw_name;
    lw_light_q     <= lw_light;
    lw_named_id_q  <= lw_name_id;
    lw_named_reg_q <= lw_name_reg;
    ix_gnt_q       <= rst_n && vmem.ix_req && grant_ix;
  end

  // Store data reads follow the same rule while sr_req stays high, and a
  // dropped sr_req withdraws a refused read
  logic              sr_gnt_q;
  logic              sr_named_q;
  logic [VREG_W-1:0] sr_named_reg_q;
  logic              sr_wait;
  logic [VREG_W-1:0] sr_name_reg;

  assign sr_wait     = sr_named_q && !sr_gnt_q && vmem.sr_req;
  assign sr_name_reg = sr_wait ? sr_named_reg_q : vmem.sr_reg;

  always @(posedge clk) begin
    sr_gnt_q       <= rst_n && vmem.sr_req && grant_sr;
    sr_named_q     <= rst_n && vmem.sr_req;
    sr_named_reg_q <= sr_name_reg;
  end

  assign vmem.lw_gnt    = lw_gnt_q;
  assign vmem.sr_gnt    = sr_gnt_q;
  assign vmem.ix_gnt    = ix_gnt_q;
  // The lanes register their store data and index reads
  always @(posedge clk) begin
    if (rst_n && vmem.sr_gnt && (!vrf_st.rd_en || vrf_st.rd_reg != sr_named_reg_q)) begin
      fail("store data grant without the read of its register");
    end
    if (vrf_st.rd_en) vrf_st.rd_data <= vrf[vrf_st.rd_reg];
    if (vrf_ix.rd_en) vrf_ix.rd_data <= vrf[vrf_ix.rd_reg];
  end

  assign vrf_ld.rd_data = '0;

  // A load write reaches the VRF in the cycle after its grant
  bit                  lw_granted_q;
  logic [ VID_W-1:0]   lw_id_q;
  logic [VREG_W-1:0]   lw_reg_q;

  always @(posedge clk) begin
    if (rst_n && vrf_ld.wr_en) begin
      for (int b = 0; b < VLENB; b++) begin
        if (vrf_ld.wr_be[b]) vrf[vrf_ld.wr_reg][8*b+:8] <= vrf_ld.wr_data[8*b+:8];
      end
      if (!lw_granted_q || lw_reg_q != vrf_ld.wr_reg) fail("load write without its grant");
    end
    if (rst_n && (vrf_st.wr_en || vrf_ix.wr_en)) fail("write on a read-only VRF port");
    lw_granted_q <= rst_n && vmem.lw_gnt;
    lw_id_q      <= lw_named_id_q;
    lw_reg_q     <= lw_named_reg_q;
  end

  // ==========================================================================
  // Network interface model
  // ==========================================================================
  // Requests are answered in order after a random latency. A request whose
  // 64-byte line lies in [error_low, error_high) gets an error response and
  // has no effect.
  typedef struct {
    bit              write;
    int              size;
    longint unsigned addr;
    logic [511:0]    data;
    bit              error;
    int              ready_at;
  } ni_request_t;

  byte unsigned remote_mem      [longint unsigned];
  ni_request_t  ni_queue        [$];
  int           beat_count;
  logic         ni_ready;
  logic         rsp_go;
  int           outstanding;
  int           max_outstanding;

  function automatic byte unsigned remote_read(longint unsigned address);
    return remote_mem.exists(address) ? remote_mem[address] : pattern(address);
  endfunction

  always @(negedge clk) begin
    ni_ready = ($urandom % 100) < ready_pct;
    rsp_go   = (rsp_pct >= 100) || (($urandom % 100) < rsp_pct);
  end

  assign mem.req_ready = ni_ready && (ni_queue.size() < NI_QUEUE);

  always @(posedge clk) begin
    if (rst_n && mem.req_valid && mem.req_ready) begin
      ni_request_t     request;
      longint unsigned line;
      line             = {mem.req_addr[31:6], 6'd0};
      request.write    = (mem.req_op == OP_WRITE);
      request.size     = 1 << mem.req_size;
      request.addr     = mem.req_addr;
      request.error    = (line >= error_low) && (line < error_high);
      request.ready_at = fixed_latency ? cycle + FIXED_LATENCY : cycle + 3 + ($urandom % 12);
      if (slow_stores && request.write) request.ready_at = cycle + STORE_LATENCY;
      if ((mem.req_addr & (request.size - 1)) != 0) begin
        fail($sformatf("remote request %h misaligned for %0d bytes", mem.req_addr, request.size));
      end
      if (mem.req_addr[31:16] == TCM_BASE[31:16]) fail("remote request to the TCM");
      if (request.write && !request.error) begin
        for (int b = 0; b < 64; b++) begin
          if (mem.req_wmask[b]) begin
            if ((line + b) < mem.req_addr || (line + b) >= mem.req_addr + request.size) begin
              fail("write mask outside the request size");
            end
            remote_mem[line+b] = mem.req_wdata[8*b+:8];
          end
        end
      end
      for (int b = 0; b < 64; b++) request.data[8*b+:8] = remote_read(line + b);
      ni_queue.push_back(request);
    end
    if (rst_n && mem.rsp_valid && mem.rsp_ready) begin
      if (mem.rsp_last) begin
        void'(ni_queue.pop_front());
        beat_count <= 0;
      end else begin
        beat_count <= beat_count + 1;
      end
    end
  end

  // Error responses are single beats
  always_comb begin
    mem.rsp_valid  = 1'b0;
    mem.rsp_status = ST_OK;
    mem.rsp_beat   = '0;
    mem.rsp_last   = 1'b0;
    mem.rsp_data   = '0;
    if (ni_queue.size() > 0 && cycle >= ni_queue[0].ready_at && rsp_go) begin
      automatic bit multi = !ni_queue[0].write && ni_queue[0].size > 16 && !ni_queue[0].error;
      mem.rsp_valid  = 1'b1;
      mem.rsp_status = ni_queue[0].error ? ST_ERR : ST_OK;
      mem.rsp_beat   = multi ? 2'(beat_count) : 2'(ni_queue[0].addr[5:4]);
      mem.rsp_last   = multi ? (beat_count == 3) : 1'b1;
      mem.rsp_data   = ni_queue[0].data[128*mem.rsp_beat+:128];
    end
  end

  int requests;

  always @(posedge clk) begin
    if (rst_n && mem.req_valid && mem.req_ready) requests++;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      outstanding <= outstanding + int'(mem.req_valid && mem.req_ready) -
                     int'(mem.rsp_valid && mem.rsp_ready && mem.rsp_last);
    end
    if (outstanding > max_outstanding) max_outstanding = outstanding;
    if (outstanding > int'(REMOTE_OUTST)) begin
      fail($sformatf("%0d remote requests outstanding", outstanding));
    end
  end

  // ==========================================================================
  // TCM scalar port
  // ==========================================================================
  // While background is set, the scalar port reads at random and takes
  // banks from the vector port.
  logic [63:0] scalar_data;

  always @(negedge clk) begin
    if (background) begin
      tcm_scalar.req_valid = ($urandom % 100) < tcm_busy_pct;
      tcm_scalar.req_op    = TOP_READ;
      tcm_scalar.req_size  = SZ_8;
      tcm_scalar.req_addr  = 16'($urandom) & ~16'd7;
      tcm_scalar.req_wmask = '0;
    end
  end

  task automatic tcm_write(int unsigned address, logic [63:0] data);
    @(negedge clk);
    tcm_scalar.req_valid = 1'b1;
    tcm_scalar.req_op    = TOP_WRITE;
    tcm_scalar.req_size  = SZ_8;
    tcm_scalar.req_addr  = 16'(address);
    tcm_scalar.req_wdata = data;
    tcm_scalar.req_wmask = 8'hFF;
    while (!tcm_scalar.req_ready) @(negedge clk);
    @(negedge clk);
    tcm_scalar.req_valid = 1'b0;
  endtask

  task automatic tcm_read(int unsigned address, output logic [63:0] data);
    @(negedge clk);
    tcm_scalar.req_valid = 1'b1;
    tcm_scalar.req_op    = TOP_READ;
    tcm_scalar.req_size  = SZ_8;
    tcm_scalar.req_addr  = 16'(address);
    tcm_scalar.req_wmask = '0;
    while (!tcm_scalar.req_ready) @(negedge clk);
    @(negedge clk);
    tcm_scalar.req_valid = 1'b0;
    @(negedge clk);
    data = tcm_scalar.rsp_rdata;
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // The model executes a command on its own copy of memory and registers
  // and returns the check report the core must see.
  typedef struct {
    bit              valid;
    bit              fault;
    bit              trim;
    int              vstart;
    longint unsigned addr;
    int              cause;
  } report_t;

  typedef enum int {
    AREA_NONE,
    AREA_TCM,
    AREA_SHARED,
    AREA_DRAM
  } area_e;

  byte unsigned    model_mem[longint unsigned];
  logic [VLEN-1:0] model_vrf[N_VREGS];

  function automatic byte unsigned model_read(longint unsigned address);
    return model_mem.exists(address) ? model_mem[address] : pattern(address);
  endfunction

  function automatic area_e area_of(longint unsigned address);
    if (address[63:32] != 0) return AREA_NONE;
    if (address[31:16] == TCM_BASE[31:16]) return AREA_TCM;
    if (address >= 64'h1000_0000 && address < 64'h1020_0000) return AREA_SHARED;
    if (address[31]) return AREA_DRAM;
    return AREA_NONE;
  endfunction

  function automatic bit in_error(longint unsigned address);
    longint unsigned line;
    line = address & ~64'd63;
    return area_of(address) > AREA_TCM && line >= error_low && line < error_high;
  endfunction

  // PMP entry 0 is a locked read-only NAPOT region of 256 bytes, entry 1 a
  // locked read-only NA4 word in the middle of a 32-byte block. An access of
  // bytes bytes that covers only part of the word fails, load or store.
  localparam longint unsigned NA4_WORD = 64'h1000_4124;

  function automatic bit na4_overlap(longint unsigned address, int bytes);
    return address < NA4_WORD + 4 && address + bytes > NA4_WORD;
  endfunction

  function automatic bit pmp_denied(longint unsigned address, bit store, int bytes = 1);
    if (na4_overlap(
            address, bytes
        ) && !(address >= NA4_WORD && address + bytes <= NA4_WORD + 4)) begin
      return 1'b1;
    end
    return store && ((address >= 64'h1000_4000 && address < 64'h1000_4100) || na4_overlap(
        address, bytes
    ));
  endfunction

  // Lane-order byte of byte b of element j at width w bytes
  function automatic int lane_byte(int j, int w, int b);
    int slot;
    slot = j % (32 / w);
    return 8 * (slot % 4) + w * (slot / 4) + b;
  endfunction

  function automatic int mask_bit(int i);
    return 64 * (i % 4) + i / 4;
  endfunction

  function automatic longint unsigned element_address(vmem_cmd_t c, int j, int f, int w,
                                                      int fields);
    if (c.mode inside {VM_IDX_UNO, VM_IDX_ORD}) begin
      int              index_w;
      longint unsigned index;
      index_w = 1 << c.eew;
      index   = 0;
      for (int b = 0; b < index_w; b++) begin
        index[8*b+:8] = model_vrf[c.vs2+j/(32/index_w)][8*lane_byte(j, index_w, b)+:8];
      end
      return c.base + index + f * w;
    end else if (c.mode == VM_STRIDED) begin
      return c.base + j * c.stride + f * w;
    end
    return c.base + (j * fields + f) * w;
  endfunction

  // Error lines that a command may touch, by its kind. Masked-off elements
  // count too, because a load may fetch a whole word for its active ones.
  bit error_lines_load [longint unsigned];
  bit error_lines_store[longint unsigned];

  function automatic void note_error_lines(vmem_cmd_t c);
    int log2_w;
    int w;
    int evl;
    int fields;
    bit whole;
    bit mask_mode;
    whole     = (c.mode == VM_WHOLE);
    mask_mode = (c.mode == VM_MASK);
    log2_w    = mask_mode ? 0 : (c.mode inside {VM_IDX_UNO, VM_IDX_ORD}) ? int'(c.sew) : int'(c.eew);
    w         = 1 << log2_w;
    evl       = whole ? (c.nf + 1) * (32 / w) : c.vl;
    fields    = (whole || mask_mode) ? 1 : c.nf + 1;
    for (int j = c.vstart; j < evl; j++) begin
      for (int f = 0; f < fields; f++) begin
        longint unsigned address;
        address = element_address(c, j, f, w, fields);
        if (in_error(address)) begin
          if (c.store) error_lines_store[address&~64'd63] = 1'b1;
          else error_lines_load[address&~64'd63] = 1'b1;
        end
      end
    end
  endfunction

  // Set by the model when an active element meets an error response
  // without a precise fault, so at least one bus error of the command's
  // kind is owed
  bit model_owes_bus_err;

  function automatic report_t model(vmem_cmd_t c, bit error_first = 1'b1);
    report_t         report;
    int              log2_w;
    int              w;
    int              per_reg;
    int              evl;
    int              fields;
    bit              mask_mode;
    bit              whole;
    bit              indexed;
    longint unsigned address;

    model_owes_bus_err = 1'b0;
    note_error_lines(c);

    report       = '{0, 0, 0, 0, 0, 0};
    report.valid = !c.range_ok;
    whole        = (c.mode == VM_WHOLE);
    mask_mode    = (c.mode == VM_MASK);
    indexed      = c.mode inside {VM_IDX_UNO, VM_IDX_ORD};
    log2_w       = mask_mode ? 0 : (indexed ? int'(c.sew) : int'(c.eew));
    w            = 1 << log2_w;
    per_reg      = 32 / w;
    evl          = whole ? (c.nf + 1) * per_reg : c.vl;
    fields       = (whole || mask_mode) ? 1 : c.nf + 1;

    for (int j = c.vstart; j < evl; j++) begin
      bit active;
      active = c.vm || whole || mask_mode || model_vrf[0][mask_bit(j)];
      if (!active) continue;

      // Checked segment stores probe every field before writing any
      for (int pass = (c.store && fields > 1 && !c.range_ok) ? 0 : 1; pass < 2; pass++) begin
        for (int f = 0; f < fields; f++) begin
          bit faulted;
          int cause;

          address = element_address(c, j, f, w, fields);

          // Element check
          faulted = 1'b0;
          cause   = 0;
          if (!c.range_ok) begin
            if ((address % w) != 0) begin
              faulted = 1'b1;
              cause   = c.store ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
            end else if (area_of(address) == AREA_NONE || pmp_denied(address, c.store, w)) begin
              faulted = 1'b1;
              cause   = c.store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
            end
          end
          if (faulted) begin
            report.fault  = !(c.ff && j > 0);
            report.trim   = c.ff && j > 0;
            report.vstart = j;
            report.addr   = address;
            report.cause  = cause;
            return report;
          end

          // An error response on an element of a checked load that comes
          // back before the report is a precise fault at that element, which
          // stays unwritten. Otherwise the element is written as zero.
          if (pass == 1 && !c.store && !c.range_ok && error_first && in_error(address)) begin
            report.fault  = !(c.ff && j > 0);
            report.trim   = c.ff && j > 0;
            report.vstart = j;
            report.addr   = address;
            report.cause  = CAUSE_LOAD_FAULT;
            return report;
          end

          // Element access
          if (pass == 1) begin
            int register;
            if (in_error(address)) model_owes_bus_err = 1'b1;
            register = (whole ? c.vd + j / per_reg : c.vd + f * c.data_regs + j / per_reg) % 32;
            if (mask_mode) begin
              for (int t = 0; t < 8; t++) begin
                if (c.store) begin
                  if (!in_error(address)) model_mem[address][t] = model_vrf[c.vd][mask_bit(8*j+t)];
                end else begin
                  model_vrf[c.vd][mask_bit(8*j+t)] = in_error(address) ? 1'b0 :
                      model_read(address) [t];
                end
              end
            end else begin
              for (int b = 0; b < w; b++) begin
                if (c.store) begin
                  if (!in_error(address)) begin
                    model_mem[address+b] = model_vrf[register][8*lane_byte(j, w, b)+:8];
                  end
                end else begin
                  model_vrf[register][8*lane_byte(j, w, b)+:8] = in_error(address) ? 8'd0 :
                      model_read(address + b);
                end
              end
            end
          end
        end
      end
    end
    return report;
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================
  typedef struct {
    longint unsigned addr;
    bit              store;
    bit              more;
  } bus_event_t;

  report_t             reports    [$];
  bus_event_t          bus_events [$];
  logic    [VID_W-1:0] accepted   [$];
  int                  done_count;

  always @(posedge clk) begin
    if (rst_n) begin
      if (vmem.cmd_valid && vmem.cmd_ready) accepted.push_back(vmem.cmd.id);
      if (vmem.chk_valid) begin
        reports.push_back('{1'b1, vmem.chk_fault, vmem.chk_trim, int'(vmem.chk_vstart),
                          vmem.chk_addr, int'(vmem.chk_cause)});
      end
      if (vmem.done_valid) begin
        if (accepted.size() == 0) begin
          fail("completion with no command");
        end else begin
          automatic logic [VID_W-1:0] oldest = accepted.pop_front();
          if (vmem.done_id != oldest) begin
            fail($sformatf("completion of id %0d, oldest command is id %0d", vmem.done_id, oldest));
          end
        end
        done_count <= done_count + 1;
      end
      // A checked command is the youngest, so its fault comes with or after
      // its own completion
      if (vmem.chk_valid && vmem.chk_fault && accepted.size() != 0) begin
        fail("fault reported before its command completed");
      end
      if (vmem.bus_err) begin
        bus_events.push_back('{vmem.bus_err_addr, vmem.bus_err_store, vmem.bus_err_more});
        bus_errors += vmem.bus_err_more ? 2 : 1;
      end else if (vmem.bus_err_store || vmem.bus_err_more) begin
        fail($sformatf("bus error flags store %0b more %0b without a bus error",
                       vmem.bus_err_store, vmem.bus_err_more));
      end
    end
  end

  // ==========================================================================
  // Register releases
  // ==========================================================================
  // A unit-stride load that passed the range check is no longer tracked by
  // the sequencer once sent. The unit must release each register of its group
  // exactly once, and none of another command.
  int unsigned owed        [ N_VREGS];
  bit          untracked_id[SB_DEPTH];

  function automatic bit untracked(vmem_cmd_t c);
    return !c.store && c.range_ok && !(c.base[63:32] == '0 && c.base[31:16] == TCM_BASE[31:16]) &&
           (c.mode inside {VM_WHOLE, VM_MASK} || (c.mode == VM_UNIT && c.nf == '0));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (vrf_ld.wr_en && untracked_id[lw_id_q] && owed[vrf_ld.wr_reg] == 0) begin
        fail($sformatf("write of v%0d after its release", vrf_ld.wr_reg));
      end
      for (int r = 0; r < N_VREGS; r++) begin
        if (vmem.wr_rel[r]) begin
          if (owed[r] == 0) fail($sformatf("release of v%0d, which no load owes", r));
          else owed[r]--;
        end
      end
      if (vmem.cmd_valid && vmem.cmd_ready) begin
        untracked_id[vmem.cmd.id] = untracked(vmem.cmd);
        if (untracked(vmem.cmd)) begin
          for (int k = 0; k < int'(vmem.cmd.data_regs); k++) owed[(int'(vmem.cmd.vd)+k)%N_VREGS]++;
        end
      end
    end
  end

  function automatic void check_released(string label);
    for (int r = 0; r < N_VREGS; r++) begin
      if (owed[r] != 0) fail($sformatf("%s: v%0d not released by %0d loads", label, r, owed[r]));
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic send(vmem_cmd_t c);
    @(negedge clk);
    vmem.cmd       = c;
    vmem.cmd_valid = 1'b1;
    while (!vmem.cmd_ready) @(negedge clk);
    @(negedge clk);
    vmem.cmd_valid = 1'b0;
  endtask

  // Leaves the command valid after acceptance, so that the next call offers
  // its own in the following cycle
  task automatic send_back_to_back(vmem_cmd_t c);
    @(negedge clk);
    vmem.cmd       = c;
    vmem.cmd_valid = 1'b1;
    while (!vmem.cmd_ready) @(negedge clk);
  endtask

  // The core holds every younger instruction behind a checked one until the
  // report, so the next command waits for it
  task automatic send_in_order(vmem_cmd_t c, int reports_before);
    int waited;
    send(c);
    if (!c.range_ok) begin
      waited = 0;
      while (reports.size() <= reports_before && waited < BATCH_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
    end
    repeat ($urandom % 3) @(negedge clk);
  endtask

  function automatic longint unsigned pick_base(int area, int span);
    case (area)
      0:       return 64'h0001_0000 + ($urandom % (TCM_SIZE - span));
      1:       return 64'h1000_0000 + ($urandom % 32768);
      2:       return 64'h8000_0000 + ($urandom % 32768);
      3:       return 64'h0200_0000 + ($urandom % 256);
      4:       return 64'h0001_FFC0 + ($urandom % 64);
      default: return 64'h1000_3F00 + ($urandom % 512);
    endcase
  endfunction

  function automatic vmem_cmd_t random_command(int position, int id);
    vmem_cmd_t c;
    int        log2_w;
    int        w;
    int        per_reg;
    int        emul;
    int        choice;

    c       = '0;
    c.id    = VID_W'(id);
    c.store = $urandom % 2;
    choice  = $urandom % 10;
    case (choice)
      3, 4:    c.mode = VM_STRIDED;
      5:       c.mode = VM_IDX_UNO;
      6:       c.mode = VM_IDX_ORD;
      7:       c.mode = VM_WHOLE;
      8:       c.mode = VM_MASK;
      default: c.mode = VM_UNIT;
    endcase

    // Widths, fields and register groups
    log2_w = $urandom % 4;
    c.eew  = ew_e'(log2_w);
    c.sew  = ew_e'($urandom % 4);
    if (c.mode inside {VM_IDX_UNO, VM_IDX_ORD}) begin
      c.eew  = ew_e'($urandom % 2);
      log2_w = int'(c.sew);
    end
    w       = 1 << log2_w;
    per_reg = 32 / w;
    if (c.mode inside {VM_UNIT, VM_STRIDED, VM_IDX_UNO, VM_IDX_ORD} && ($urandom % 3 == 0)) begin
      c.nf = 3'($urandom % 8);
    end
    emul = 8 / (c.nf + 1);
    emul = (emul >= 8) ? 8 : (emul >= 4) ? 4 : (emul >= 2) ? 2 : 1;
    if (c.mode inside {VM_IDX_UNO, VM_IDX_ORD}) emul = (emul > 2) ? 2 : emul;
    c.data_regs = 4'(emul);
    c.idx_regs = 4'd2;

    // Elements, in bytes for mask commands
    c.vl = VL_W'($urandom % (per_reg * emul + 1));
    if (c.mode == VM_MASK) c.vl = VL_W'($urandom % 33);
    if (c.mode == VM_WHOLE) c.nf = ($urandom % 2) ? 3'd0 : (($urandom % 2) ? 3'd1 : 3'd3);
    c.vstart = ($urandom % 4 == 0) ? VL_W'($urandom % (c.vl + 1)) : '0;
    c.vm = ($urandom % 3 != 0);
    c.vd = VREG_W'(8 * (position + 1));
    c.vs2 = VREG_W'(4);
    c.ff = !c.store && c.mode == VM_UNIT && ($urandom % 4 == 0);

    // Addresses
    c.stride = ($urandom % 2) ? 64'(w * (($urandom % 9) - 3)) : 64'($urandom % 200) - 64'd50;
    c.base = pick_base(($urandom % 8 < 6) ? ($urandom % 3) : 3 + ($urandom % 3), 8 * 32 + 64);
    if ($urandom % 4 != 0) c.base = c.base & ~64'(w - 1);

    // The core's unit-stride range check
    c.range_ok = 1'b0;
    if (c.mode inside {VM_UNIT, VM_WHOLE, VM_MASK} && ($urandom % 3 != 0)) begin
      int              evl;
      int              fields;
      longint unsigned low;
      longint unsigned high;
      bit              ok;
      evl    = (c.mode == VM_WHOLE) ? (c.nf + 1) * per_reg : c.vl;
      fields = (c.mode == VM_UNIT) ? c.nf + 1 : 1;
      low    = c.base + c.vstart * fields * w;
      high   = c.base + evl * fields * w - 1;
      ok     = (c.base % w == 0) && area_of(c.base) != AREA_NONE;
      if (evl > c.vstart) begin
        for (longint unsigned a = low; a <= high; a++) begin
          if (area_of(a) != area_of(c.base) || pmp_denied(a, c.store) || na4_overlap(a, 1)) begin
            ok = 1'b0;
          end
        end
      end
      c.range_ok = ok;
    end
    c.pc = 64'(position);
    return c;
  endfunction

  // ==========================================================================
  // Outcomes of checked loads
  // ==========================================================================
  // Whether an error response of a checked load returns before its report
  // depends on timing. Both outcomes are modelled, and the report of the DUT
  // selects the one its registers must match.
  bit                 dual      [4];
  bit                 owes      [4];
  bit                 owes_first[4];
  bit                 owes_later[4];
  report_t            if_first  [4];
  report_t            if_later  [4];
  logic    [VLEN-1:0] vrf_first [4] [N_VREGS];
  logic    [VLEN-1:0] vrf_later [4] [N_VREGS];
  int                 firsts;
  int                 laters;

  function automatic bit same_report(report_t a, report_t b);
    return a.valid == b.valid && a.fault == b.fault && a.trim == b.trim &&
           (!(a.fault || a.trim) || (a.vstart == b.vstart && a.addr == b.addr && a.cause == b.cause));
  endfunction

  function automatic report_t model_both(vmem_cmd_t c, int k);
    logic [VLEN-1:0] saved[N_VREGS];
    report_t         report;
    dual[k] = 1'b0;
    if (c.store || c.range_ok) begin
      report  = model(c);
      owes[k] = model_owes_bus_err;
      return report;
    end
    foreach (model_vrf[r]) saved[r] = model_vrf[r];
    if_first[k]   = model(c, 1'b1);
    owes_first[k] = model_owes_bus_err;
    foreach (model_vrf[r]) vrf_first[k][r] = model_vrf[r];
    foreach (model_vrf[r]) model_vrf[r] = saved[r];
    if_later[k]   = model(c, 1'b0);
    owes_later[k] = model_owes_bus_err;
    foreach (model_vrf[r]) vrf_later[k][r] = model_vrf[r];
    dual[k] = !same_report(if_first[k], if_later[k]);
    owes[k] = owes_later[k];
    return if_later[k];
  endfunction

  // Picks the outcome of every dual command from the reports received
  function automatic void resolve(report_t expected[4], int count, output report_t chosen[4]);
    int next;
    next = 0;
    for (int k = 0; k < count; k++) begin
      chosen[k] = expected[k];
      if (dual[k] && next < reports.size()) begin
        bit first;
        first = same_report(reports[next], if_first[k]);
        chosen[k] = first ? if_first[k] : if_later[k];
        owes[k]   = first ? owes_first[k] : owes_later[k];
        if (first) firsts++;
        else laters++;
        foreach (model_vrf[r]) begin
          if (vrf_first[k][r] !== vrf_later[k][r]) begin
            model_vrf[r] = first ? vrf_first[k][r] : vrf_later[k][r];
          end
        end
      end
      if (expected[k].valid) next++;
    end
  endfunction

  // ==========================================================================
  // Checks after a batch
  // ==========================================================================
  task automatic wait_complete(int count, string label);
    int waited;
    waited = 0;
    while ((done_count < count || !vmem.idle) && waited < BATCH_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (waited < BATCH_TIMEOUT) check_released(label);
    if (waited >= BATCH_TIMEOUT) begin
      fail($sformatf(
           "%s: %0d of %0d commands done after %0d cycles, idle %0b",
           label,
           done_count,
           count,
           BATCH_TIMEOUT,
           vmem.idle
           ));
    end
  endtask

  // Every bus error must lie on an error line that a command of its kind
  // may touch, and every command that met an error response without a
  // precise fault must have raised at least one. An error flagged only
  // through bus_err_more has no address or kind, so it may stand for
  // either. The last error leaves the unit a cycle after it goes idle.
  task automatic check_bus_errors(vmem_cmd_t commands[4], int count, string label);
    int loads_given;
    int stores_given;
    int more;
    int loads_owed;
    int stores_owed;
    repeat (4) @(posedge clk);
    loads_given  = 0;
    stores_given = 0;
    more         = 0;
    loads_owed   = 0;
    stores_owed  = 0;
    foreach (bus_events[e]) begin
      longint unsigned line;
      line = bus_events[e].addr & ~64'd63;
      if (bus_events[e].store && !error_lines_store.exists(line)) begin
        fail($sformatf("%s: store bus error at %h, where no store meets an error",
                       label, bus_events[e].addr));
      end
      if (!bus_events[e].store && !error_lines_load.exists(line)) begin
        fail($sformatf("%s: load bus error at %h, where no load meets an error",
                       label, bus_events[e].addr));
      end
      if (bus_events[e].store) stores_given++;
      else loads_given++;
      if (bus_events[e].more) more++;
    end
    for (int k = 0; k < count; k++) begin
      if (owes[k] && commands[k].store) stores_owed++;
      if (owes[k] && !commands[k].store) loads_owed++;
    end
    if (stores_given + more < stores_owed || loads_given + more < loads_owed) begin
      fail($sformatf(
           "%s: %0d load and %0d store bus errors and %0d more, owed by %0d loads and %0d stores",
           label,
           loads_given,
           stores_given,
           more,
           loads_owed,
           stores_owed
           ));
    end
    bus_load_errors  += loads_given;
    bus_store_errors += stores_given;
    bus_more_errors  += more;
    bus_events.delete();
    error_lines_load.delete();
    error_lines_store.delete();
  endtask

  function automatic void compare_reports(vmem_cmd_t commands[4], report_t expected[4], int count,
                                          int batch);
    int next;
    next = 0;
    for (int k = 0; k < count; k++) begin
      if (!expected[k].valid) continue;
      if (next >= reports.size()) begin
        fail($sformatf("batch %0d command %0d: no check report", batch, k));
      end else begin
        report_t got;
        bit      stopped;
        got     = reports[next];
        stopped = expected[k].fault || expected[k].trim;
        if (got.fault != expected[k].fault || got.trim != expected[k].trim ||
            (stopped && (got.vstart != expected[k].vstart || got.addr != expected[k].addr ||
                         got.cause != expected[k].cause))) begin
          fail($sformatf(
               "batch %0d command %0d mode %0d: report f%0d t%0d vstart %0d addr %h cause %0d, expected f%0d t%0d vstart %0d addr %h cause %0d",
               batch,
               k,
               commands[k].mode,
               got.fault,
               got.trim,
               got.vstart,
               got.addr,
               got.cause,
               expected[k].fault,
               expected[k].trim,
               expected[k].vstart,
               expected[k].addr,
               expected[k].cause
               ));
        end
      end
      next++;
    end
    if (next != reports.size()) begin
      fail($sformatf("batch %0d: %0d check reports, expected %0d", batch, reports.size(), next));
    end
  endfunction

  function automatic void compare_registers(vmem_cmd_t commands[4], int count, int batch);
    for (int r = 0; r < N_VREGS; r++) begin
      if (vrf[r] !== model_vrf[r]) begin
        fail($sformatf(
             "batch %0d v%0d\n  got      %h\n  expected %h", batch, r, vrf[r], model_vrf[r]));
        for (int k = 0; k < count; k++) begin
          $display(
              "  command %0d store %0d mode %0d eew %0d sew %0d nf %0d vl %0d vstart %0d vm %0d base %h stride %0d range_ok %0d vd %0d regs %0d",
              k, commands[k].store, commands[k].mode, commands[k].eew, commands[k].sew,
              commands[k].nf, commands[k].vl, commands[k].vstart, commands[k].vm, commands[k].base,
              $signed(commands[k].stride), commands[k].range_ok, commands[k].vd,
              commands[k].data_regs);
        end
        model_vrf[r] = vrf[r];
      end
    end
  endfunction

  // Every TCM byte and every remote byte either side wrote, so that a stray
  // write is found as well as a missing one
  task automatic compare_memory();
    logic [63:0] data;
    for (int a = 0; a < TCM_SIZE && errors <= 20; a += 8) begin
      tcm_read(a, data);
      for (int b = 0; b < 8; b++) begin
        longint unsigned address;
        address = 64'(TCM_BASE) + 64'(a + b);
        if (data[8*b+:8] !== model_read(address)) begin
          fail($sformatf(
               "TCM byte %h is %h, expected %h", address, data[8*b+:8], model_read(address)));
        end
      end
    end
    foreach (remote_mem[a]) begin
      if (remote_mem[a] !== model_read(a)) begin
        fail($sformatf("remote byte %h is %h, expected %h", a, remote_mem[a], model_read(a)));
      end
      if (errors > 20) break;
    end
    foreach (model_mem[a]) begin
      if (area_of(a) != AREA_TCM && remote_read(a) !== model_mem[a]) begin
        fail($sformatf("remote byte %h is %h, expected %h", a, remote_read(a), model_mem[a]));
      end
      if (errors > 20) break;
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Random commands of every kind in batches of up to three, with random
  // grants, ready, latency and TCM contention
  task automatic run_random(bit inject_errors);
    for (int batch = 0; batch < BATCHES; batch++) begin
      vmem_cmd_t commands[4];
      report_t   expected[4];
      int        count;

      grant_pct    = 40 + $urandom % 61;
      ready_pct    = 30 + $urandom % 71;
      tcm_busy_pct = $urandom % 60;
      count        = 1 + $urandom % 3;
      if (inject_errors && batch % 40 == 5) begin
        error_low  = 64'h8000_0000 + 64 * ($urandom % 512);
        error_high = error_low + 64 * (1 + $urandom % 64);
      end
      if (inject_errors && batch % 40 == 25) begin
        error_low  = 64'h1000_0000 + 64 * ($urandom % 512);
        error_high = error_low + 64 * (1 + $urandom % 64);
      end

      for (int k = 0; k < count; k++) begin
        commands[k] = random_command(k, (batch * 4 + k) % SB_DEPTH);
        expected[k] = model_both(commands[k], k);
      end

      done_count = 0;
      reports.delete();
      for (int k = 0; k < count; k++) send_in_order(commands[k], reports.size());
      wait_complete(count, $sformatf("batch %0d", batch));
      resolve(expected, count, expected);
      check_bus_errors(commands, count, $sformatf("batch %0d", batch));
      compare_reports(commands, expected, count, batch);
      compare_registers(commands, count, batch);
      if (errors > 10) break;
    end
    background = 1'b0;
    @(negedge clk);
    tcm_scalar.req_valid = 1'b0;
    compare_memory();
  endtask

  // Four remote unit-stride loads at a fixed latency must fill the
  // outstanding window
  task automatic run_outstanding();
    vmem_cmd_t c;
    int        start;
    grant_pct     = 100;
    ready_pct     = 100;
    fixed_latency = 1'b1;
    done_count    = 0;
    start         = cycle;
    for (int k = 0; k < 4; k++) begin
      c           = '0;
      c.id        = VID_W'(k);
      c.mode      = VM_UNIT;
      c.eew       = EW_64;
      c.data_regs = 4'd8;
      c.vl        = VL_W'(32);
      c.vm        = 1'b1;
      c.vd        = VREG_W'(8 * k);
      c.base      = 64'h1000_0000 + 64'(4096 * k);
      c.range_ok  = 1'b1;
      void'(model(c));
      send(c);
    end
    wait_complete(4, "outstanding");
    $display("remote unit-stride loads, 4 x 256 bytes at latency %0d: %0d cycles, %0d outstanding",
             FIXED_LATENCY, cycle - start, max_outstanding);
    if (max_outstanding != int'(REMOTE_OUTST)) begin
      fail($sformatf(
           "at most %0d remote requests outstanding, expected %0d", max_outstanding, REMOTE_OUTST));
    end
    for (int r = 0; r < N_VREGS; r++) begin
      if (vrf[r] !== model_vrf[r]) fail($sformatf("v%0d differs from the model", r));
    end
  endtask

  // Streams of one-request loads (vle64 at LMUL 2, 64 bytes each) from random
  // shared-memory lines, with the network refusing requests and stalling
  // responses at random. The unit must reach 16 outstanding requests. The
  // testbench acts as the sequencer and sends a load only once the previous
  // load to its register group has released it.
  task automatic run_remote_pool();
    localparam int unsigned LOADS = 96;
    localparam int unsigned STORES = 16;
    vmem_cmd_t c;
    int        start;
    int        elapsed;
    int        load_sent_at;
    int        first_ack_at;
    int        stores_behind;
    longint    outstanding_sum;
    int        samples;
    grant_pct       = 100;
    ready_pct       = 70;
    rsp_pct         = 70;
    fixed_latency   = 1'b1;
    done_count      = 0;
    max_outstanding = 0;
    outstanding_sum = 0;
    samples         = 0;
    start           = cycle;
    fork
      begin
        for (int k = 0; k < LOADS; k++) begin
          c           = '0;
          c.id        = VID_W'(k % SB_DEPTH);
          c.mode      = VM_UNIT;
          c.eew       = EW_64;
          c.sew       = EW_64;
          c.data_regs = 4'd2;
          c.vl        = VL_W'(8);
          c.vm        = 1'b1;
          c.vd        = VREG_W'(2 * (k % 16));
          c.base      = 64'h1000_0000 + 64'(64 * ($urandom % 512));
          c.range_ok  = 1'b1;
          while (owed[c.vd] != 0 || owed[c.vd+1] != 0) @(negedge clk);
          void'(model(c));
          send_back_to_back(c);
        end
        @(negedge clk);
        vmem.cmd_valid = 1'b0;
      end
      begin
        while (done_count < int'(LOADS)) begin
          @(posedge clk);
          outstanding_sum += outstanding;
          samples++;
        end
      end
    join
    wait_complete(LOADS, "remote pool loads");
    elapsed = cycle - start;
    $display(
        "%0d one-request loads at latency %0d, 70%% request and response rate: %0d cycles, %0d outstanding at most, %0.1f on average",
        LOADS, FIXED_LATENCY, elapsed, max_outstanding, real'(outstanding_sum) / real'(samples));
    if (max_outstanding != int'(REMOTE_OUTST)) begin
      fail($sformatf(
           "at most %0d remote requests outstanding, expected %0d", max_outstanding, REMOTE_OUTST));
    end
    for (int r = 0; r < N_VREGS; r++) begin
      if (vrf[r] !== model_vrf[r]) fail($sformatf("v%0d differs from the model", r));
    end

    // Loads behind a full pool of slow DRAM stores take each tag as it frees
    ready_pct    = 100;
    rsp_pct      = 100;
    slow_stores  = 1'b1;
    done_count   = 0;
    load_sent_at = -1;
    first_ack_at = -1;
    fork
      begin
        for (int k = 0; k < int'(STORES) + 16; k++) begin
          c           = '0;
          c.id        = VID_W'(k % SB_DEPTH);
          c.store     = (k < int'(STORES));
          c.mode      = VM_UNIT;
          c.eew       = EW_64;
          c.sew       = EW_64;
          c.data_regs = 4'd2;
          c.vl        = VL_W'(8);
          c.vm        = 1'b1;
          c.vd        = c.store ? VREG_W'(2 * (k % 16)) : VREG_W'(2 * ((k - STORES) % 16));
          c.base      = c.store ? 64'h8000_0000 + 64'(64 * k) : 64'h1000_0000 + 64'(64 * k);
          c.range_ok  = 1'b1;
          while (!c.store && (owed[c.vd] != 0 || owed[c.vd+1] != 0)) @(negedge clk);
          void'(model(c));
          send_back_to_back(c);
        end
        @(negedge clk);
        vmem.cmd_valid = 1'b0;
      end
      begin
        while (load_sent_at < 0) begin
          @(posedge clk);
          if (first_ack_at < 0 && mem.rsp_valid && mem.rsp_ready && mem.rsp_last) begin
            first_ack_at = cycle;
          end
          if (mem.req_valid && mem.req_ready && mem.req_op != OP_WRITE) begin
            load_sent_at  = cycle;
            stores_behind = outstanding;
          end
        end
      end
    join
    wait_complete(STORES + 16, "loads behind stores");
    $display(
        "first load behind %0d stores sent %0d cycles after the first acknowledgement, with %0d stores outstanding",
        STORES, load_sent_at - first_ack_at, stores_behind);
    if (first_ack_at < 0 || load_sent_at - first_ack_at > 16 || stores_behind < int'(STORES) / 2) begin
      fail("the first load did not take the first tag freed by a store");
    end
    for (int r = 0; r < N_VREGS; r++) begin
      if (vrf[r] !== model_vrf[r]) fail($sformatf("v%0d differs from the model", r));
    end
    compare_memory();
    slow_stores = 1'b0;
  endtask

  // Back-to-back vle16 at LMUL 4 from the TCM, each shifted by one sample as
  // in the FIR kernel. One such load feeds one 64-element vwmacc, which
  // takes 8 cycles at 8 MACs per cycle, so a load must not take longer.
  task automatic run_tcm_stream();
    localparam int unsigned LOADS = 32;
    localparam int unsigned CYCLES_PER_LOAD = 8;
    localparam int unsigned STORE_GROUPS = 4;
    localparam int unsigned STORE_OVERHEAD = 24;
    vmem_cmd_t c;
    int        start;
    int        elapsed;
    grant_pct  = 100;
    done_count = 0;
    fork
      begin
        for (int k = 0; k < LOADS; k++) begin
          c           = '0;
          c.id        = VID_W'(k % SB_DEPTH);
          c.mode      = VM_UNIT;
          c.eew       = EW_16;
          c.sew       = EW_16;
          c.data_regs = 4'd4;
          c.vl        = VL_W'(64);
          c.vm        = 1'b1;
          c.vd        = (k % 2 == 0) ? VREG_W'(4) : VREG_W'(8);
          c.base      = 64'(TCM_BASE) + 64'h2000 + 64'(2 * k);
          c.range_ok  = 1'b1;
          void'(model(c));
          send_back_to_back(c);
        end
        @(negedge clk);
        vmem.cmd_valid = 1'b0;
      end
      begin
        @(posedge clk iff (vmem.cmd_valid && vmem.cmd_ready));
        start = cycle;
      end
    join
    wait_complete(LOADS, "TCM stream");
    elapsed = cycle - start;
    $display("TCM unit-stride loads, %0d x 128 bytes at a 2-byte offset: %0d cycles", LOADS,
             elapsed);
    if (elapsed > int'(LOADS * CYCLES_PER_LOAD)) begin
      fail($sformatf("%0d cycles for %0d loads, limit %0d", elapsed, LOADS, LOADS * CYCLES_PER_LOAD
           ));
    end
    for (int r = 0; r < N_VREGS; r++) begin
      if (vrf[r] !== model_vrf[r]) fail($sformatf("v%0d differs from the model", r));
    end

    // Aligned unit-stride stores write whole TCM rows. Each register takes
    // one cycle and the end of each instruction one more.
    done_count = 0;
    fork
      begin
        for (int k = 0; k < LOADS; k++) begin
          c           = '0;
          c.id        = VID_W'((LOADS + k) % SB_DEPTH);
          c.store     = 1'b1;
          c.mode      = VM_UNIT;
          c.eew       = EW_16;
          c.sew       = EW_16;
          c.data_regs = 4'd4;
          c.vl        = VL_W'(64);
          c.vm        = 1'b1;
          c.vd        = (k % 2 == 0) ? VREG_W'(4) : VREG_W'(8);
          c.base      = 64'(TCM_BASE) + 64'h4000 + 64'(128 * k);
          c.range_ok  = 1'b1;
          void'(model(c));
          send_back_to_back(c);
        end
        @(negedge clk);
        vmem.cmd_valid = 1'b0;
      end
      begin
        @(posedge clk iff (vmem.cmd_valid && vmem.cmd_ready));
        start = cycle;
      end
    join
    wait_complete(LOADS, "TCM store stream");
    elapsed = cycle - start;
    $display("TCM unit-stride stores, %0d x 128 bytes aligned: %0d cycles", LOADS, elapsed);
    if (elapsed > int'(LOADS * (STORE_GROUPS + 1) + STORE_OVERHEAD)) begin
      fail($sformatf("%0d cycles for %0d stores, limit %0d", elapsed, LOADS,
                     LOADS * (STORE_GROUPS + 1) + STORE_OVERHEAD));
    end
    compare_memory();
  endtask

  // Mask loads whose length is not a multiple of four bytes. The bits past
  // the last byte must keep their old value.
  task automatic run_mask_tail();
    vmem_cmd_t c;
    grant_pct = 100;
    ready_pct = 100;
    for (int k = 0; k < 40; k++) begin
      c           = '0;
      c.id        = VID_W'(k % SB_DEPTH);
      c.mode      = VM_MASK;
      c.eew       = EW_8;
      c.data_regs = 4'd1;
      c.vl        = VL_W'(1 + 4 * ($urandom % 8) + $urandom % 3);
      c.vm        = 1'b1;
      c.vd        = VREG_W'(8 + k % 8);
      c.base      = pick_base($urandom % 3, 64);
      c.range_ok  = $urandom % 2;
      done_count  = 0;
      reports.delete();
      void'(model(c));
      send_in_order(c, 0);
      wait_complete(1, $sformatf("mask load %0d", k));
      for (int r = 0; r < N_VREGS; r++) begin
        if (vrf[r] !== model_vrf[r]) begin
          fail($sformatf(
               "mask load %0d of %0d bytes at %h: v%0d\n  got      %h\n  expected %h",
               k,
               c.vl,
               c.base,
               r,
               vrf[r],
               model_vrf[r]
               ));
          model_vrf[r] = vrf[r];
        end
      end
    end
  endtask

  // Checked loads from DRAM with an error line in their first 256 bytes.
  // An error consumed before the report must give the fault at the first
  // active element in that line. One consumed later must raise a bus error
  // and leave the element zero. Both cases must occur.
  task automatic run_late_error();
    firsts    = 0;
    laters    = 0;
    grant_pct = 100;
    ready_pct = 100;
    for (int k = 0; k < 300; k++) begin
      vmem_cmd_t commands     [4];
      report_t   expected     [4];
      int        later_before;
      int        bus_before;
      commands[0]          = random_command(0, k % SB_DEPTH);
      commands[0].store    = 1'b0;
      commands[0].range_ok = 1'b0;
      commands[0].ff       = (commands[0].mode == VM_UNIT) && ($urandom % 3 == 0);
      commands[0].base     = pick_base(2, 0);
      if ($urandom % 4 != 0) begin
        commands[0].base = commands[0].base & ~64'((1 << commands[0].eew) - 1);
      end
      error_low    = (commands[0].base & ~64'd63) + 64 * ($urandom % 4);
      error_high   = error_low + 64;
      expected[0]  = model_both(commands[0], 0);
      later_before = laters;
      bus_before   = bus_errors;
      done_count   = 0;
      reports.delete();
      send_in_order(commands[0], 0);
      wait_complete(1, $sformatf("late error load %0d", k));
      resolve(expected, 1, expected);
      check_bus_errors(commands, 1, $sformatf("late error load %0d", k));
      compare_reports(commands, expected, 1, k);
      compare_registers(commands, 1, k);
      if (laters != later_before && bus_errors == bus_before) begin
        fail($sformatf("load %0d: error after the report without a bus error", k));
      end
      if (!dual[0] && bus_errors != bus_before) begin
        fail($sformatf("load %0d: bus error without an error response", k));
      end
      if (errors > 10) break;
    end
    error_low  = '1;
    error_high = '0;
    $display("%0d of 300 checked loads faulted at an early error, %0d met it after the report",
             firsts, laters);
    if (firsts < 10 || laters < 10) fail("each outcome must occur at least ten times");
  endtask

  // Indexed accesses with 64-bit indices, one group of four 32-bit elements
  // in a 32-byte block per index register, must also move a group per cycle
  task automatic run_index_rate();
    localparam int unsigned OVERHEAD = 24;
    vmem_cmd_t c;
    vmem_cmd_t commands[4];
    report_t   expected[4];
    int        start;
    int        elapsed;
    int        limit;
    grant_pct = 100;
    ready_pct = 100;

    // Indices 0, 8, 4, 12, 32, 40, 36, 44, ... at EEW 64 in v16 to v23
    for (int i = 0; i < 32; i++) begin
      int index;
      index = 32 * (i / 4) + 4 * ((i % 4 == 1) ? 2 : (i % 4 == 2) ? 1 : (i % 4));
      for (int b = 0; b < 8; b++) begin
        vrf[16+i/4][8*lane_byte(i, 8, b)+:8]       = 8'(64'(index) >> (8 * b));
        model_vrf[16+i/4][8*lane_byte(i, 8, b)+:8] = 8'(64'(index) >> (8 * b));
      end
    end

    for (int k = 0; k < 2; k++) begin
      c           = '0;
      c.id        = VID_W'(k);
      c.vm        = 1'b1;
      c.range_ok  = 1'b0;
      c.vd        = VREG_W'(8);
      c.mode      = VM_IDX_UNO;
      c.store     = (k == 1);
      c.sew       = EW_32;
      c.eew       = EW_64;
      c.data_regs = 4'd4;
      c.idx_regs  = 4'd8;
      c.vs2       = VREG_W'(16);
      c.vl        = VL_W'(32);
      c.base      = 64'(TCM_BASE) + 64'h5000;
      limit       = c.vl / 4 + OVERHEAD;
      commands[0] = c;
      expected[0] = model(c);
      done_count  = 0;
      reports.delete();
      fork
        send(c);
        begin
          @(posedge clk iff (vmem.cmd_valid && vmem.cmd_ready));
          start = cycle;
        end
      join
      wait_complete(1, $sformatf("index rate command %0d", k));
      elapsed = cycle - start;
      $display("index rate: store %0d, %0d elements in %0d cycles", c.store, c.vl, elapsed);
      if (elapsed > limit) begin
        fail($sformatf("command %0d took %0d cycles, limit %0d", k, elapsed, limit));
      end
      compare_reports(commands, expected, 1, k);
      compare_registers(commands, 1, k);
    end
    compare_memory();
  endtask

  // One checked command at a time, timed from acceptance to completion.
  // Strided and indexed accesses with four elements in a 32-byte block and
  // one group in each row must move a group per cycle, and a remote strided
  // load must send one request per 64-byte word. A store with two partial
  // groups in one TCM row waits for the read-modify-write of the first in
  // the same bank, which the architecture allows, so its time is printed
  // but not held to the limit.
  task automatic run_group_rate();
    localparam int unsigned OVERHEAD = 24;
    localparam int unsigned REMOTE_EXTRA = 16 + 15;
    vmem_cmd_t c;
    vmem_cmd_t commands[4];
    report_t   expected[4];
    int        start;
    int        elapsed;
    int        limit;
    bit        timed;
    string     note;
    grant_pct = 100;
    ready_pct = 100;

    // Indices 0, 8, 4, 12, 32, 40, 36, 44, ... at EEW 16 in v16 to v19
    for (int i = 0; i < 64; i++) begin
      int index;
      index = 32 * (i / 4) + 4 * ((i % 4 == 1) ? 2 : (i % 4 == 2) ? 1 : (i % 4));
      for (int b = 0; b < 2; b++) begin
        vrf[16+i/16][8*lane_byte(i, 2, b)+:8]       = 8'(index >> (8 * b));
        model_vrf[16+i/16][8*lane_byte(i, 2, b)+:8] = 8'(index >> (8 * b));
      end
    end

    for (int k = 0; k < 8; k++) begin
      c          = '0;
      c.id       = VID_W'(k % SB_DEPTH);
      c.vm       = 1'b1;
      c.range_ok = 1'b0;
      c.vd       = VREG_W'(8);
      timed      = 1'b1;
      limit      = 0;
      unique case (k)
        0, 1, 2: begin
          // vlse16 and vsse16 from the TCM
          c.mode      = VM_STRIDED;
          c.store     = (k != 0);
          c.eew       = EW_16;
          c.data_regs = 4'd8;
          c.vl        = VL_W'(128);
          c.stride    = (k == 2) ? 64'd8 : 64'd4;
          c.base      = 64'(TCM_BASE) + 64'h3000;
          timed       = (k != 1);
          limit       = c.vl / 4 + OVERHEAD;
        end
        3, 4: begin
          // vluxei16 and vsuxei16 of 32-bit elements from the TCM
          c.mode      = VM_IDX_UNO;
          c.store     = (k == 4);
          c.sew       = EW_32;
          c.eew       = EW_16;
          c.data_regs = 4'd8;
          c.idx_regs  = 4'd4;
          c.vs2       = VREG_W'(16);
          c.vl        = VL_W'(64);
          c.base      = 64'(TCM_BASE) + 64'h5000;
          limit       = c.vl / 4 + OVERHEAD;
        end
        7: begin
          // vsse32 over the NA4 word, which must stop at element 5
          c.mode      = VM_STRIDED;
          c.store     = 1'b1;
          c.eew       = EW_32;
          c.data_regs = 4'd2;
          c.vl        = VL_W'(16);
          c.stride    = 64'd4;
          c.base      = 64'h1000_4110;
          timed       = 1'b0;
        end
        default: begin
          // vlse64 and vsse64 at an 8-byte stride from DRAM
          c.mode      = VM_STRIDED;
          c.store     = (k == 6);
          c.eew       = EW_64;
          c.data_regs = 4'd8;
          c.vl        = VL_W'(32);
          c.stride    = 64'd8;
          c.base      = 64'h8000_2000;
          limit       = c.vl / 4 + OVERHEAD + REMOTE_EXTRA;
        end
      endcase
      commands[0] = c;
      expected[0] = model(c);
      done_count  = 0;
      requests    = 0;
      reports.delete();
      fork
        send(c);
        begin
          @(posedge clk iff (vmem.cmd_valid && vmem.cmd_ready));
          start = cycle;
        end
      join
      wait_complete(1, $sformatf("group rate command %0d", k));
      elapsed = cycle - start;
      note    = timed ? "" : ", not timed";
      $display(
          "group rate: mode %0d store %0d stride %0d, %0d elements in %0d cycles, %0d remote requests%s",
          c.mode, c.store, c.stride, c.vl, elapsed, requests, note);
      if (timed && elapsed > limit) begin
        fail($sformatf("command %0d took %0d cycles, limit %0d", k, elapsed, limit));
      end
      if ((k == 5 || k == 6) && requests != 4) begin
        fail($sformatf("%0d remote requests for 256 bytes in four words", requests));
      end
      if (k == 7 && !(expected[0].fault && expected[0].vstart == 5)) begin
        fail("the model does not stop the NA4 store at element 5");
      end
      compare_reports(commands, expected, 1, k);
      compare_registers(commands, 1, k);
    end
    compare_memory();
  endtask

  initial begin
    logic [63:0] data;
    errors           = 0;
    cycle            = 0;
    bus_errors       = 0;
    bus_load_errors  = 0;
    bus_store_errors = 0;
    bus_more_errors  = 0;
    beat_count       = 0;
    outstanding      = 0;
    max_outstanding  = 0;
    done_count       = 0;
    requests         = 0;
    firsts           = 0;
    laters           = 0;
    grant_pct        = 70;
    ready_pct        = 70;
    rsp_pct          = 100;
    tcm_busy_pct     = 0;
    fixed_latency    = 1'b0;
    slow_stores      = 1'b0;
    background       = 1'b0;
    error_low        = '1;
    error_high       = '0;
    rst_n            = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "vlsu_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    vmem.cmd_valid       = 1'b0;
    vmem.cmd             = '0;
    tcm_scalar.req_valid = 1'b0;
    tcm_scalar.req_op    = TOP_READ;
    tcm_scalar.req_size  = SZ_8;
    tcm_scalar.req_addr  = '0;
    tcm_scalar.req_wdata = '0;
    tcm_scalar.req_wmask = '0;

    // PMP, windows and registers
    foreach (pmp_cfg[e]) begin
      pmp_cfg[e]  = '0;
      pmp_addr[e] = '0;
    end
    pmp_cfg[0]    = 8'h99;
    pmp_addr[0]   = 54'h0400_101F;
    pmp_cfg[1]    = 8'h91;
    pmp_addr[1]   = 54'h0400_1049;
    cfg           = '0;
    cfg.valid     = 1'b1;
    cfg.bank_log2 = 3'd4;
    cfg.dram_en   = 1'b1;
    cfg.dram_log2 = 5'd31;
    for (int r = 0; r < N_VREGS; r++) begin
      for (int b = 0; b < VLENB; b++) vrf[r][8*b+:8] = 8'($urandom);
    end
    // Indices in v4 and v5 are small and mostly aligned
    for (int b = 0; b < 2 * VLENB; b++) begin
      vrf[4+b/VLENB][8*(b%VLENB)+:8] = 8'(($urandom % 4 == 0) ? $urandom % 256 : 8 * ($urandom % 24));
    end

    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // TCM fill through the scalar port
    for (int a = 0; a < TCM_SIZE; a += 8) begin
      for (int b = 0; b < 8; b++) data[8*b+:8] = pattern(64'(TCM_BASE) + 64'(a + b));
      tcm_write(a, data);
    end
    for (int r = 0; r < N_VREGS; r++) model_vrf[r] = vrf[r];

    case (test_name)
      "vlsu_random": begin
        background = 1'b1;
        run_random(1'b0);
        if (bus_errors != 0)
          fail($sformatf("%0d bus errors without an error response", bus_errors));
      end
      "vlsu_bus_err": begin
        background = 1'b1;
        run_random(1'b1);
        if (bus_load_errors == 0 || bus_store_errors == 0) begin
          fail("bus errors of both loads and stores must occur");
        end
      end
      "vlsu_outstanding": begin
        run_outstanding();
      end
      "vlsu_tcm_stream": begin
        run_tcm_stream();
      end
      "vlsu_mask_tail": begin
        run_mask_tail();
      end
      "vlsu_late_err": begin
        run_late_error();
      end
      "vlsu_remote_pool": begin
        run_remote_pool();
      end
      "vlsu_group_rate": begin
        run_group_rate();
      end
      "vlsu_index_rate": begin
        run_index_rate();
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    $display(
        "%0d errors, %0d bus errors (%0d given for loads, %0d for stores, %0d more), at most %0d remote requests outstanding",
        errors, bus_errors, bus_load_errors, bus_store_errors, bus_more_errors, max_outstanding);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
