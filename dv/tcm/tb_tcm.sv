// ============================================================================
// tb_tcm.sv : Unit testbench for the tile TCM
// ============================================================================

module tb_tcm;

  import jv_pkg::*;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  localparam int unsigned TCM_SIZE = 65536;
  localparam int unsigned ROW_BYTES = 32;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned STARVE_LIMIT = 8;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  jv_tcm_if #(.DATA_W(64)) scalar_if ();
  jv_tcm_if #(.DATA_W(256)) vector_if ();

  jv_tcm u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .scalar(scalar_if),
      .vector(vector_if)
  );

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef enum int {
    AREA_WHOLE,
    AREA_HOT,
    AREA_CONFLICT
  } area_e;

  typedef struct packed {
    logic         valid;
    tcm_op_e      op;
    size_e        size;
    logic [15:0]  addr;
    logic [255:0] wdata;
    logic [31:0]  wmask;
  } req_t;

  // Expected response and the row image needed to undo a write cut by reset
  typedef struct {
    bit           check;
    logic [255:0] data;
    logic [31:0]  lanes;
    bit           rmw;
    int unsigned  row_addr;
    logic [255:0] old_row;
    logic [31:0]  old_known;
  } expect_t;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  logic        [7:0] mem_m   [TCM_SIZE];
  bit                known_m [TCM_SIZE];
  expect_t           s_exp_q [       $];
  expect_t           v_exp_q [       $];

  int unsigned       errors;
  int unsigned       cycle;
  int unsigned       s_done;
  int unsigned       v_done;
  int unsigned       amo_done[      16] [2];

  function automatic logic [63:0] sext32(logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  function automatic logic [63:0] amo_ref(tcm_op_e op, bit word, logic [63:0] mem,
                                          logic [63:0] operand);
    logic signed [63:0] a;
    logic signed [63:0] b;
    logic        [63:0] ua;
    logic        [63:0] ub;
    logic        [63:0] result;
    a  = word ? sext32(mem[31:0]) : mem;
    b  = word ? sext32(operand[31:0]) : operand;
    ua = word ? {32'd0, mem[31:0]} : mem;
    ub = word ? {32'd0, operand[31:0]} : operand;
    case (op)
      TOP_AMOSWAP: result = b;
      TOP_AMOADD:  result = a + b;
      TOP_AMOXOR:  result = a ^ b;
      TOP_AMOAND:  result = a & b;
      TOP_AMOOR:   result = a | b;
      TOP_AMOMIN:  result = (a < b) ? a : b;
      TOP_AMOMAX:  result = (a > b) ? a : b;
      TOP_AMOMINU: result = (ua < ub) ? ua : ub;
      TOP_AMOMAXU: result = (ua > ub) ? ua : ub;
      default: begin
        result = 'x;
        $fatal(1, "amo_ref: bad op %0d", op);
      end
    endcase
    return result;
  endfunction

  function automatic void snapshot_row(input int unsigned row_addr, output logic [255:0] data,
                                       output logic [31:0] known);
    for (int unsigned i = 0; i < ROW_BYTES; i++) begin
      data[i*8+:8] = mem_m[row_addr+i];
      known[i]     = known_m[row_addr+i];
    end
  endfunction

  function automatic void restore_row(int unsigned row_addr, logic [255:0] data,
                                      logic [31:0] known);
    for (int unsigned i = 0; i < ROW_BYTES; i++) begin
      mem_m[row_addr+i]   = data[i*8+:8];
      known_m[row_addr+i] = known[i];
    end
  endfunction

  // Scalar request, performed at acceptance
  function automatic expect_t apply_scalar(req_t req);
    expect_t            e;
    int unsigned        dw_addr;
    int unsigned        lane_lo;
    int unsigned        lane_n;
    logic        [63:0] old_dw;
    bit                 old_known;
    logic        [63:0] operand;
    logic        [63:0] result;
    e          = '{default: '0};
    dw_addr    = int'(req.addr) & ~7;
    e.row_addr = int'(req.addr) & ~31;
    snapshot_row(e.row_addr, e.old_row, e.old_known);
    old_known = 1'b1;
    for (int unsigned i = 0; i < 8; i++) begin
      old_dw[i*8+:8] = mem_m[dw_addr+i];
    end
    case (req.op)
      TOP_READ: begin
        e.check = 1'b1;
        e.data  = 256'(old_dw);
        for (int unsigned i = 0; i < 8; i++) begin
          e.lanes[i] = known_m[dw_addr+i];
        end
      end
      TOP_WRITE: begin
        e.rmw = 1'b1;
        for (int unsigned i = 0; i < 8; i++) begin
          if (req.wmask[i]) begin
            mem_m[dw_addr+i]   = req.wdata[i*8+:8];
            known_m[dw_addr+i] = 1'b1;
          end
        end
      end
      default: begin
        e.rmw   = 1'b1;
        e.check = 1'b1;
        e.data  = 256'(old_dw);
        lane_lo = (req.size == SZ_4) ? int'(req.addr[2]) * 4 : 0;
        lane_n  = (req.size == SZ_4) ? 4 : 8;
        for (int unsigned i = lane_lo; i < lane_lo + lane_n; i++) begin
          e.lanes[i] = known_m[dw_addr+i];
          old_known  = old_known && known_m[dw_addr+i];
        end
        operand = req.wdata[63:0] >> (8 * lane_lo);
        result  = amo_ref(req.op, req.size == SZ_4, old_dw >> (8 * lane_lo), operand);
        for (int unsigned i = 0; i < lane_n; i++) begin
          mem_m[dw_addr+lane_lo+i]   = result[i*8+:8];
          known_m[dw_addr+lane_lo+i] = old_known;
        end
        amo_done[req.op][req.size==SZ_8]++;
      end
    endcase
    return e;
  endfunction

  // Vector request, performed at acceptance
  function automatic expect_t apply_vector(req_t req);
    expect_t e;
    e          = '{default: '0};
    e.row_addr = int'(req.addr);
    snapshot_row(e.row_addr, e.old_row, e.old_known);
    if (req.op == TOP_READ) begin
      e.check = 1'b1;
      e.data  = e.old_row;
      e.lanes = e.old_known;
    end else begin
      // Only partial rows are read-modify-write and can be cut by reset
      e.rmw = !(&req.wmask);
      for (int unsigned i = 0; i < ROW_BYTES; i++) begin
        if (req.wmask[i]) begin
          mem_m[req.addr+i]   = req.wdata[i*8+:8];
          known_m[req.addr+i] = 1'b1;
        end
      end
    end
    return e;
  endfunction

  task automatic compare(string port, expect_t e, logic [255:0] actual, int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i++) begin
      if (e.check && e.lanes[i] && actual[i*8+:8] !== e.data[i*8+:8]) begin
        errors++;
        $error("%s response byte %0d at row 0x%04h: got %02h expected %02h (cycle %0d)", port, i,
               e.row_addr, actual[i*8+:8], e.data[i*8+:8], cycle);
        return;
      end
    end
  endtask

  // ==========================================================================
  // Stimulus knobs
  // ==========================================================================
  area_e       area;
  int unsigned s_rate;
  int unsigned v_rate;
  int unsigned s_write_pct;
  int unsigned s_amo_pct;
  int unsigned v_write_pct;
  int unsigned v_full_pct;
  int unsigned replace_pct;
  bit          traffic_on;
  req_t        s_script    [$];
  req_t        v_script    [$];

  function automatic logic [15:0] rand_row();
    logic [15:0] addr;
    addr = 16'($urandom) & 16'hFFE0;
    case (area)
      AREA_HOT: addr = {7'd0, 1'($urandom), 3'($urandom), 5'd0};
      AREA_CONFLICT: addr = {7'd0, 1'($urandom), 2'd0, 1'($urandom), 5'd0};
      default: if ($urandom_range(1) == 0) addr = {6'd0, 2'($urandom), 3'($urandom), 5'd0};
    endcase
    return addr;
  endfunction

  function automatic req_t scalar_amo(tcm_op_e op, size_e size, logic [15:0] addr,
                                      logic [63:0] operand);
    req_t req;
    req       = '0;
    req.valid = 1'b1;
    req.op    = op;
    req.size  = size;
    req.addr  = addr;
    req.wdata = 256'(operand);
    return req;
  endfunction

  function automatic req_t rand_scalar();
    req_t        req;
    int unsigned pick;
    int unsigned bytes;
    req       = '0;
    req.valid = ($urandom_range(99) < s_rate);
    pick      = $urandom_range(99);
    if (pick < s_amo_pct) begin
      req.op   = tcm_op_e'($urandom_range(12, 4));
      req.size = ($urandom_range(1) == 0) ? SZ_4 : SZ_8;
    end else if (pick < s_amo_pct + s_write_pct) begin
      req.op   = TOP_WRITE;
      req.size = size_e'($urandom_range(3));
    end else begin
      req.op   = TOP_READ;
      req.size = size_e'($urandom_range(3));
    end
    bytes     = 1 << req.size;
    req.addr  = rand_row() | (16'($urandom_range(31)) & ~16'(bytes - 1));
    req.wdata = 256'({$urandom, $urandom});
    if (req.op == TOP_WRITE) begin
      // Mostly the natural mask of the size, sometimes any byte pattern
      if ($urandom_range(4) == 0) begin
        req.wmask = 32'(8'($urandom));
      end else begin
        req.wmask = 32'(((1 << bytes) - 1) << req.addr[2:0]);
      end
    end
    return req;
  endfunction

  function automatic req_t rand_vector();
    req_t req;
    req       = '0;
    req.valid = ($urandom_range(99) < v_rate);
    req.op    = ($urandom_range(99) < v_write_pct) ? TOP_WRITE : TOP_READ;
    req.size  = SZ_32;
    req.addr  = rand_row();
    for (int unsigned i = 0; i < 8; i++) begin
      req.wdata[i*32+:32] = $urandom;
    end
    if ($urandom_range(99) < v_full_pct) begin
      req.wmask = '1;
    end else if ($urandom_range(19) == 0) begin
      req.wmask = '0;
    end else begin
      req.wmask = $urandom;
    end
    return req;
  endfunction

  // ==========================================================================
  // Per-cycle driver, checker and model update
  // ==========================================================================
  req_t        s_cur;
  req_t        v_cur;
  int unsigned s_wait;
  int unsigned v_wait;
  bit          in_reset_q;
  bit          first_after_reset;

  always_comb begin
    scalar_if.req_valid = s_cur.valid;
    scalar_if.req_op    = s_cur.op;
    scalar_if.req_size  = s_cur.size;
    scalar_if.req_addr  = s_cur.addr;
    scalar_if.req_wdata = s_cur.wdata[63:0];
    scalar_if.req_wmask = s_cur.wmask[7:0];
    vector_if.req_valid = v_cur.valid;
    vector_if.req_op    = v_cur.op;
    vector_if.req_size  = v_cur.size;
    vector_if.req_addr  = v_cur.addr;
    vector_if.req_wdata = v_cur.wdata;
    vector_if.req_wmask = v_cur.wmask;
  end

  function automatic req_t next_scalar();
    if (s_script.size() != 0) return s_script.pop_front();
    if (!traffic_on) return '0;
    return rand_scalar();
  endfunction

  function automatic req_t next_vector();
    if (v_script.size() != 0) return v_script.pop_front();
    if (!traffic_on) return '0;
    return rand_vector();
  endfunction

  // Undo the writes that reset cut off, newest first
  task automatic reset_cut();
    expect_t pending[$];
    pending = {s_exp_q, v_exp_q};
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (pending[i].rmw) begin
        restore_row(pending[i].row_addr, pending[i].old_row, pending[i].old_known);
      end
    end
    s_exp_q.delete();
    v_exp_q.delete();
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end

    if (!rst_n) begin
      if (scalar_if.req_ready || vector_if.req_ready) begin
        errors++;
        $error("req_ready high in reset (cycle %0d)", cycle);
      end
      if (scalar_if.rsp_valid || vector_if.rsp_valid) begin
        errors++;
        $error("response in reset (cycle %0d)", cycle);
      end
      if (!in_reset_q) begin
        reset_cut();
      end
      in_reset_q        <= 1'b1;
      first_after_reset <= 1'b1;
      s_wait            <= 0;
      v_wait            <= 0;
    end else begin
      in_reset_q        <= 1'b0;
      first_after_reset <= 1'b0;

      // The first cycle after reset finds every bank free and the scalar port first
      if (first_after_reset) begin
        if (s_cur.valid && !scalar_if.req_ready) begin
          errors++;
          $error("scalar request refused in the first cycle after reset");
        end
        if (v_cur.valid && (s_cur.addr[7:5] != v_cur.addr[7:5] || !s_cur.valid)
            && !vector_if.req_ready) begin
          errors++;
          $error("vector request refused in the first cycle after reset");
        end
      end

      // Responses
      if (scalar_if.rsp_valid) begin
        if (s_exp_q.size() == 0) begin
          errors++;
          $error("scalar response without request (cycle %0d)", cycle);
        end else begin
          compare("scalar", s_exp_q.pop_front(), 256'(scalar_if.rsp_rdata), 8);
        end
      end
      if (vector_if.rsp_valid) begin
        if (v_exp_q.size() == 0) begin
          errors++;
          $error("vector response without request (cycle %0d)", cycle);
        end else begin
          compare("vector", v_exp_q.pop_front(), vector_if.rsp_rdata, 32);
        end
      end

      // Accepted requests
      if (scalar_if.req_valid && scalar_if.req_ready) begin
        s_exp_q.push_back(apply_scalar(s_cur));
        s_done++;
        s_cur  <= next_scalar();
        s_wait <= 0;
      end else if (s_cur.valid && s_wait < 3 && $urandom_range(
              99
          ) < replace_pct && s_script.size() == 0) begin
        // A requester may withdraw a request that was not accepted
        s_cur  <= next_scalar();
        s_wait <= 0;
      end else if (s_cur.valid) begin
        s_wait <= s_wait + 1;
      end else begin
        s_cur <= next_scalar();
      end

      if (vector_if.req_valid && vector_if.req_ready) begin
        v_exp_q.push_back(apply_vector(v_cur));
        v_done++;
        v_cur  <= next_vector();
        v_wait <= 0;
      end else if (v_cur.valid) begin
        v_wait <= v_wait + 1;
      end else begin
        v_cur <= next_vector();
      end

      if (s_wait > STARVE_LIMIT || v_wait > STARVE_LIMIT) begin
        errors++;
        $error("request waited %0d/%0d cycles (cycle %0d)", s_wait, v_wait, cycle);
      end
    end
  end

  // ==========================================================================
  // Sequencing helpers
  // ==========================================================================
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset(int unsigned n);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (n) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic drain();
    int unsigned guard;
    int unsigned limit;
    traffic_on = 1'b0;
    guard      = 0;
    limit      = 1000 + 20 * (s_script.size() + v_script.size());
    while ((s_script.size() != 0 || v_script.size() != 0 || s_cur.valid || v_cur.valid
            || s_exp_q.size() != 0 || v_exp_q.size() != 0) && guard < limit) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= limit) begin
      $fatal(1, "drain did not finish");
    end
  endtask

  // Fill the area with known data through full-row vector writes
  task automatic preload(int unsigned lo, int unsigned hi);
    req_t req;
    for (int unsigned a = lo; a < hi; a += ROW_BYTES) begin
      req       = '0;
      req.valid = 1'b1;
      req.op    = TOP_WRITE;
      req.size  = SZ_32;
      req.addr  = 16'(a);
      req.wmask = '1;
      for (int unsigned i = 0; i < 8; i++) begin
        req.wdata[i*32+:32] = $urandom;
      end
      v_script.push_back(req);
    end
    drain();
  endtask

  function automatic req_t idle_req();
    return '0;
  endfunction

  function automatic req_t vreq(tcm_op_e op, logic [15:0] addr, logic [31:0] mask);
    req_t req;
    req       = '0;
    req.valid = 1'b1;
    req.op    = op;
    req.size  = SZ_32;
    req.addr  = addr;
    req.wmask = mask;
    for (int unsigned i = 0; i < 8; i++) begin
      req.wdata[i*32+:32] = $urandom;
    end
    return req;
  endfunction

  function automatic req_t sreq(tcm_op_e op, logic [15:0] addr, logic [7:0] mask);
    req_t req;
    req       = '0;
    req.valid = 1'b1;
    req.op    = op;
    req.size  = SZ_8;
    req.addr  = addr;
    req.wmask = 32'(mask);
    req.wdata = 256'({$urandom, $urandom});
    return req;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic run_random();
    area        = AREA_WHOLE;
    s_rate      = 70;
    v_rate      = 70;
    s_write_pct = 35;
    s_amo_pct   = 15;
    v_write_pct = 50;
    v_full_pct  = 30;
    replace_pct = 10;
    traffic_on  = 1'b1;
    wait_cycles(30000);
    drain();
  endtask

  task automatic run_amo();
    logic [63:0] patterns[8];
    logic [15:0] addr;
    patterns = '{
        64'h0,
        64'h1,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000,
        64'h0000_0000_8000_0000,
        64'h0000_0000_7FFF_FFFF,
        64'hFFFF_FFFF_0000_0001
    };
    // Each op, size and word half against edge operands, read back by both ports
    for (int op = int'(TOP_AMOSWAP); op <= int'(TOP_AMOMAXU); op++) begin
      for (int sz = 0; sz < 2; sz++) begin
        for (int half = 0; half < 2 - sz; half++) begin
          for (int p = 0; p < 8; p++) begin
            addr = 16'h0400 + 16'(op * 64 + p * 8 + half * 4);
            v_script.push_back(vreq(TOP_WRITE, addr & 16'hFFE0, 32'hFFFF_FFFF));
            s_script.push_back(sreq(TOP_WRITE, addr & 16'hFFF8, 8'hFF));
            s_script[$].wdata = 256'(patterns[(p+3)%8]);
            s_script.push_back(scalar_amo(
                               tcm_op_e'(op),
                               sz ? SZ_8 : SZ_4,
                               addr,
                               patterns[p] ^ (sz ? 64'h0 : {patterns[7-p][31:0], patterns[p][31:0]})
                               ));
            s_script.push_back(scalar_amo(tcm_op_e'(op), sz ? SZ_8 : SZ_4, addr, patterns[(p+5)%8]
                               ));
            s_script.push_back(sreq(TOP_READ, addr & 16'hFFF8, 8'h00));
            v_script.push_back(vreq(TOP_READ, addr & 16'hFFE0, 32'h0));
            drain();
          end
        end
      end
    end
    // AMO-heavy random traffic with vector reads and partial writes around it
    area        = AREA_HOT;
    s_rate      = 90;
    v_rate      = 50;
    s_write_pct = 10;
    s_amo_pct   = 70;
    v_write_pct = 30;
    v_full_pct  = 20;
    replace_pct = 0;
    traffic_on  = 1'b1;
    wait_cycles(8000);
    drain();
    for (int op = int'(TOP_AMOSWAP); op <= int'(TOP_AMOMAXU); op++) begin
      for (int sz = 0; sz < 2; sz++) begin
        if (amo_done[op][sz] == 0) begin
          errors++;
          $error("AMO %0d size %0d never issued", op, sz);
        end
      end
    end
  endtask

  task automatic run_conflict();
    logic [15:0] row;
    // Back-to-back read-after-write across the ports on one row
    for (int k = 0; k < 64; k++) begin
      row = {7'd0, 1'($urandom), 2'd0, 1'($urandom), 5'd0};
      case (k % 8)
        0: begin
          s_script.push_back(sreq(TOP_WRITE, row | 16'h8, 8'h3C));
          v_script.push_back(idle_req());
          v_script.push_back(vreq(TOP_READ, row, '0));
        end
        1: begin
          v_script.push_back(vreq(TOP_WRITE, row, 32'h00FF_F00F));
          s_script.push_back(idle_req());
          s_script.push_back(sreq(TOP_READ, row | 16'h10, 8'h0));
        end
        2: begin
          v_script.push_back(vreq(TOP_WRITE, row, '1));
          s_script.push_back(idle_req());
          s_script.push_back(sreq(TOP_READ, row | 16'h18, 8'h0));
        end
        3: begin
          s_script.push_back(scalar_amo(TOP_AMOADD, SZ_8, row, 64'h1));
          v_script.push_back(idle_req());
          v_script.push_back(vreq(TOP_WRITE, row, 32'h0000_0F0F));
          s_script.push_back(sreq(TOP_READ, row, 8'h0));
        end
        4: begin
          // Same cycle, same bank: the arbiter orders them
          s_script.push_back(sreq(TOP_WRITE, row, 8'hFF));
          v_script.push_back(vreq(TOP_WRITE, row, 32'h0000_00F0));
          s_script.push_back(sreq(TOP_READ, row, 8'h0));
          v_script.push_back(vreq(TOP_READ, row, '0));
        end
        5: begin
          s_script.push_back(sreq(TOP_READ, row, 8'h0));
          v_script.push_back(vreq(TOP_WRITE, row, '1));
          s_script.push_back(sreq(TOP_READ, row, 8'h0));
        end
        6: begin
          v_script.push_back(vreq(TOP_WRITE, row, 32'hF000_0000));
          v_script.push_back(vreq(TOP_WRITE, row, 32'h0F00_0000));
          s_script.push_back(sreq(TOP_WRITE, row | 16'h18, 8'h81));
          v_script.push_back(vreq(TOP_READ, row, '0));
        end
        default: begin
          s_script.push_back(scalar_amo(TOP_AMOSWAP, SZ_4, row | 16'h4, 64'hDEAD_BEEF_0000_0000));
          s_script.push_back(scalar_amo(TOP_AMOMAXU, SZ_4, row | 16'h4, 64'hFFFF_FFFF_0000_0000));
          v_script.push_back(vreq(TOP_READ, row, '0));
        end
      endcase
      drain();
    end
    // Both ports on two banks at full rate
    area        = AREA_CONFLICT;
    s_rate      = 100;
    v_rate      = 100;
    s_write_pct = 40;
    s_amo_pct   = 10;
    v_write_pct = 60;
    v_full_pct  = 30;
    replace_pct = 0;
    traffic_on  = 1'b1;
    wait_cycles(20000);
    drain();
  endtask

  task automatic run_reset();
    area        = AREA_HOT;
    s_rate      = 80;
    v_rate      = 80;
    s_write_pct = 40;
    s_amo_pct   = 20;
    v_write_pct = 50;
    v_full_pct  = 30;
    replace_pct = 0;
    traffic_on  = 1'b1;
    for (int k = 0; k < 60; k++) begin
      wait_cycles($urandom_range(200, 3));
      do_reset($urandom_range(4, 1));
    end
    wait_cycles(500);
    drain();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    string       test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "tcm_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    errors     = 0;
    cycle      = 0;
    s_done     = 0;
    v_done     = 0;
    traffic_on = 1'b0;
    s_cur      = '0;
    v_cur      = '0;
    in_reset_q = 1'b0;
    area       = AREA_HOT;
    for (int unsigned i = 0; i < TCM_SIZE; i++) known_m[i] = 1'b0;
    for (int i = 0; i < 16; i++) amo_done[i] = '{0, 0};

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    case (test)
      "tcm_random": begin
        preload(0, TCM_SIZE);
        run_random();
      end
      "tcm_amo": begin
        preload(0, 2048);
        run_amo();
      end
      "tcm_conflict": begin
        preload(0, 1024);
        run_conflict();
      end
      "tcm_reset": begin
        preload(0, 1024);
        run_reset();
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    if (s_done < 100 || v_done < 100) begin
      errors++;
      $error("too little traffic: %0d scalar, %0d vector", s_done, v_done);
    end
    $display("%s: %0d scalar and %0d vector requests, %0d cycles", test, s_done, v_done, cycle);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
