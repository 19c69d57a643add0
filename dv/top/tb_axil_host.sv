// ============================================================================
// tb_axil_host.sv : AXI4-Lite manager model with response checks
// ============================================================================

module tb_axil_host
  import jv_pkg::*;
(
    input  logic               clk,
    input  logic               rst_ni,
    input  logic               check_en,
    output logic               awvalid,
    input  logic               awready,
    output logic [AXIL_AW-1:0] awaddr,
    output logic [        2:0] awprot,
    output logic               wvalid,
    input  logic               wready,
    output logic [AXIL_DW-1:0] wdata,
    output logic [        3:0] wstrb,
    input  logic               bvalid,
    output logic               bready,
    input  logic [        1:0] bresp,
    output logic               arvalid,
    input  logic               arready,
    output logic [AXIL_AW-1:0] araddr,
    output logic [        2:0] arprot,
    input  logic               rvalid,
    output logic               rready,
    input  logic [AXIL_DW-1:0] rdata,
    input  logic [        1:0] rresp
);

  // Response deadline from the specification, plus the cycle of the handshake
  localparam int unsigned ANSWER_CYCLES = 16;

  int unsigned ready_pct;
  int unsigned n_violations;
  int unsigned writes_pending;
  int unsigned reads_pending;
  semaphore    write_lock;
  semaphore    read_lock;

  logic        bvalid_q, bready_q, rvalid_q, rready_q;
  logic [1:0]  bresp_q;
  logic [33:0] r_pl_q;

  initial begin
    if (!$value$plusargs("axil_ready_pct=%d", ready_pct)) ready_pct = 60;
    n_violations   = 0;
    writes_pending = 0;
    reads_pending  = 0;
    write_lock     = new(1);
    read_lock      = new(1);
    awvalid        = 1'b0;
    wvalid         = 1'b0;
    arvalid        = 1'b0;
    bready         = 1'b0;
    rready         = 1'b0;
    awaddr         = '0;
    araddr         = '0;
    awprot         = '0;
    arprot         = '0;
    wdata          = '0;
    wstrb          = '0;
  end

  // Set by a test whose writes must be presented in the cycle they are issued
  bit no_delay = 1'b0;

  function automatic void violation(string msg);
    n_violations++;
    $error("tb_axil_host: %s", msg);
  endfunction

  // ==========================================================================
  // Write: AW and W in random order, then B with random back-pressure
  // ==========================================================================
  // The tasks drive and sample on the falling edge, so what they see is what
  // the array samples on the next rising edge.
  task automatic write(logic [AXIL_AW-1:0] addr, logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strb = 4'hF);
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned waited;
    bit          aw_done;
    bit          w_done;
    bit          aw_hs;
    bit          w_hs;
    write_lock.get();
    @(negedge clk);
    aw_delay = (!no_delay && $urandom_range(1)) ? $urandom_range(3) : 0;
    w_delay  = (!no_delay && $urandom_range(1)) ? $urandom_range(3) : 0;
    aw_done  = 1'b0;
    w_done   = 1'b0;
    awaddr   = addr;
    awprot   = 3'($urandom);
    wdata    = data;
    wstrb    = strb;
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_delay == 0) awvalid = 1'b1;
      if (!w_done && w_delay == 0) wvalid = 1'b1;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      aw_hs = awvalid && awready;
      w_hs  = wvalid && wready;
      @(negedge clk);
      if (aw_hs) begin
        awvalid = 1'b0;
        aw_done = 1'b1;
      end
      if (w_hs) begin
        wvalid = 1'b0;
        w_done = 1'b1;
      end
    end
    writes_pending++;

    // Response
    waited = 0;
    forever begin
      bready = chance(ready_pct);
      if (bvalid && bready) begin
        resp = bresp;
        break;
      end
      if (!bvalid && ++waited > ANSWER_CYCLES) begin
        violation($sformatf("write to %h not answered within %0d cycles", addr, ANSWER_CYCLES));
        resp = 2'bxx;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    bready = 1'b0;
    writes_pending--;
    write_lock.put();
  endtask

  // ==========================================================================
  // Read
  // ==========================================================================
  task automatic read(logic [AXIL_AW-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    int unsigned waited;
    bit          hs;
    read_lock.get();
    @(negedge clk);
    araddr  = addr;
    arprot  = 3'($urandom);
    arvalid = 1'b1;
    do begin
      hs = arready;
      @(negedge clk);
    end while (!hs);
    arvalid = 1'b0;
    reads_pending++;
    waited = 0;
    forever begin
      rready = chance(ready_pct);
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        break;
      end
      if (!rvalid && ++waited > ANSWER_CYCLES) begin
        violation($sformatf("read of %h not answered within %0d cycles", addr, ANSWER_CYCLES));
        data = 'x;
        resp = 2'bxx;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    rready = 1'b0;
    reads_pending--;
    read_lock.put();
  endtask

  // Write that must answer OKAY
  task automatic write_ok(logic [AXIL_AW-1:0] addr, logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, resp);
    if (resp != AXI_OKAY) violation($sformatf("write %h to %h answered %0d", data, addr, resp));
  endtask

  task automatic read_ok(logic [AXIL_AW-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp != AXI_OKAY) violation($sformatf("read of %h answered %0d", addr, resp));
  endtask

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // ==========================================================================
  // Subordinate response rules
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_ni && check_en) begin
      if (bvalid_q && !bready_q && (!bvalid || bresp != bresp_q)) begin
        violation("B dropped or changed before bready");
      end
      if (rvalid_q && !rready_q && (!rvalid || {rdata, rresp} != r_pl_q)) begin
        violation("R dropped or changed before rready");
      end
      if (bvalid && writes_pending == 0) violation("bvalid without a write");
      if (rvalid && reads_pending == 0) violation("rvalid without a read");
      if (bvalid && bresp != AXI_OKAY && bresp != AXI_SLVERR) violation("bresp not OKAY/SLVERR");
      if (rvalid && rresp != AXI_OKAY && rresp != AXI_SLVERR) violation("rresp not OKAY/SLVERR");
    end
    bvalid_q <= bvalid;
    bready_q <= bready;
    bresp_q  <= bresp;
    rvalid_q <= rvalid;
    rready_q <= rready;
    r_pl_q   <= {rdata, rresp};
  end

endmodule
