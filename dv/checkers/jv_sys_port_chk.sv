// ============================================================================
// jv_sys_port_chk.sv : Bound assertions for jv_sys_port
// ============================================================================

module jv_sys_port_chk (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  3:0] m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic [  2:0] m_axi_awprot,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_bid,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  3:0] m_axi_rid,
    input logic         m_axi_rlast,

    // AXI4-Lite subordinate
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,

    // Mesh links
    input logic                  req_valid,
    input logic                  req_head,
    input jv_pkg::req_pl_t       req_payload,
    input logic            [1:0] req_credit,
    input logic            [1:0] req_push,
    input logic            [1:0] req_push_ready,
    input logic                  rsp_valid,
    input logic                  rsp_vc,
    input logic                  rsp_head,
    input logic                  rsp_tail,
    input jv_pkg::dest_t         rsp_dst,
    input jv_pkg::rsp_pl_t       rsp_payload,
    input logic            [1:0] rsp_credit,
    input logic                  dma_req_valid,
    input logic                  dma_req_head,
    input jv_pkg::req_pl_t       dma_req_payload,
    input logic                  dma_rsp_valid,
    input logic                  dma_rsp_tail,
    input jv_pkg::rsp_pl_t       dma_rsp_payload,
    input logic                  dma_step_take,
    input logic            [1:0] dma_step_chan,
    input logic            [3:0] dma_hold,
    input logic            [3:0] dma_idle,
    input logic                  dma_r_beat,
    input logic            [3:0] dma_r_slot,
    input logic                  dma_b_resp,
    input logic            [3:0] dma_b_slot,

    // DMA burst buffer
    input logic            [1:0] dma_buf_push,
    input logic            [1:0] dma_buf_push_ready,
    input logic                  dma_buf_r_write,
    input logic                  dma_buf_rsp_write,
    input logic                  dma_buf_tx_read,
    input logic                  dma_buf_w_read,
    input logic            [1:0] dma_buf_wq_count,
    input logic                  dma_buf_w_inflight
);

  import jv_pkg::*;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Reset
  // ==========================================================================
  a_ready_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !m_axi_bready
                && !m_axi_rready && req_credit == '0
  );
  a_valid_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !s_axil_bvalid
                && !s_axil_rvalid
  );

  // Read data and write responses are never held back
  a_rready :
  assert property (@(posedge clk_i) rst_ni |-> m_axi_rready);
  a_bready :
  assert property (@(posedge clk_i) rst_ni |-> m_axi_bready);

  // ==========================================================================
  // AXI4 handshakes
  // ==========================================================================
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                                  m_axi_awburst, m_axi_awcache, m_axi_awprot}
  ));
  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
                                  m_axi_arburst, m_axi_arcache, m_axi_arprot}
  ));

  // Tile bursts are INCR of 32-byte beats, at most two beats, never across
  // 64 bytes. DMA bursts (IDs 12 to 15) are whole 64-byte words, at most 16
  // beats, inside one 4 KiB page.
  a_ar_shape :
  assert property (
    m_axi_arvalid && m_axi_arid < 4'd12 |-> m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 && m_axi_arlen <= 8'd1
                      && m_axi_araddr[4:0] == '0 && (m_axi_arlen == '0 || m_axi_araddr[5] == 1'b0)
  );
  a_aw_shape :
  assert property (
    m_axi_awvalid && m_axi_awid < 4'd12 |-> m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 && m_axi_awlen <= 8'd1
                      && m_axi_awaddr[4:0] == '0 && (m_axi_awlen == '0 || m_axi_awaddr[5] == 1'b0)
  );

  a_ar_dma_shape :
  assert property (
    m_axi_arvalid && m_axi_arid >= 4'd12 |-> m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01
      && m_axi_arlen <= 8'd15 && m_axi_arlen[0] && m_axi_araddr[5:0] == '0
      && {1'b0, m_axi_araddr[11:6]} + {3'd0, m_axi_arlen[4:1]} <= 7'd63
  );
  a_aw_dma_shape :
  assert property (
    m_axi_awvalid && m_axi_awid >= 4'd12 |-> m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01
      && m_axi_awlen <= 8'd15 && m_axi_awlen[0] && m_axi_awaddr[5:0] == '0
      && {1'b0, m_axi_awaddr[11:6]} + {3'd0, m_axi_awlen[4:1]} <= 7'd63
  );

  // ==========================================================================
  // Outstanding transactions and W after AW
  // ==========================================================================
  int unsigned axi_out;
  int unsigned aw_seen;
  int unsigned w_bursts;
  logic        aw_take;
  logic        w_take;

  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take  = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      axi_out  <= 0;
      aw_seen  <= 0;
      w_bursts <= 0;
    end else begin
      axi_out <= axi_out + int'(aw_take) + int'(m_axi_arvalid && m_axi_arready)
                 - int'(m_axi_bvalid && m_axi_bready)
                 - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      aw_seen <= aw_seen + int'(aw_take);
      w_bursts <= w_bursts + int'(w_take && m_axi_wlast);
    end
  end

  a_outstanding :
  assert property (axi_out <= 16);
  // The AW of a burst is taken or presented before its first W beat is taken
  a_w_after_aw :
  assert property (w_take |-> aw_seen + int'(m_axi_awvalid) > w_bursts);

  // ==========================================================================
  // WLAST and the order table, observed on the AXI ports
  // ==========================================================================
  // A write burst's beats are counted and matched with its AW in order.
  // Every transaction is kept with its 64-byte lines until RLAST or B, and
  // at each AR or AW handshake no overlapping transaction may be outstanding
  // or waiting on the other channel, except reads beside reads. Tile IDs
  // are never reused while outstanding. DMA IDs carry several bursts, which
  // finish in issue order.
  typedef struct {
    logic [3:0]  id;
    logic        write;
    logic [33:0] first;
    logic [33:0] last;
  } axi_txn_t;

  int unsigned aw_len_q [$];
  int unsigned w_count_q[$];
  int unsigned w_beats;
  axi_txn_t    txn_q    [$];

  function automatic logic [33:0] last_line(logic [39:0] addr, logic [7:0] len);
    return addr[39:6] + 34'(len[7:1]);
  endfunction

  function automatic logic txn_busy(logic [33:0] first, logic [33:0] last, bit reads_too);
    foreach (txn_q[i]) begin
      if ((txn_q[i].write || reads_too) && txn_q[i].first <= last && first <= txn_q[i].last) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic id_busy(logic [3:0] id, bit write);
    foreach (txn_q[i]) begin
      if (txn_q[i].id == id && txn_q[i].write == write) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int oldest(logic [3:0] id, bit write);
    foreach (txn_q[i]) begin
      if (txn_q[i].id == id && txn_q[i].write == write) begin
        return i;
      end
    end
    return -1;
  endfunction

  logic [33:0] aw_first;
  logic [33:0] aw_last;
  logic [33:0] ar_first;
  logic [33:0] ar_last;

  assign aw_first = m_axi_awaddr[39:6];
  assign aw_last  = last_line(m_axi_awaddr, m_axi_awlen);
  assign ar_first = m_axi_araddr[39:6];
  assign ar_last  = last_line(m_axi_araddr, m_axi_arlen);

  always_ff @(posedge clk_i) begin
    int index;
    if (!rst_ni) begin
      aw_len_q.delete();
      w_count_q.delete();
      txn_q.delete();
      w_beats <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_len_q.push_back(int'(m_axi_awlen) + 1);
        a_aw_order :
        assert (!txn_busy(
            aw_first, aw_last, 1'b1
        ) && !(m_axi_arvalid && ar_first <= aw_last && aw_first <= ar_last))
        else $error("write to lines %h to %h issued over an outstanding access", aw_first, aw_last);
        a_aw_id_free :
        assert (m_axi_awid >= 4'd12 || !id_busy(m_axi_awid, 1'b1))
        else $error("write id %0d reused while outstanding", m_axi_awid);
      end
      if (m_axi_arvalid && m_axi_arready) begin
        a_ar_order :
        assert (!txn_busy(
            ar_first, ar_last, 1'b0
        ) && !(m_axi_awvalid && aw_first <= ar_last && ar_first <= aw_last))
        else $error("read of lines %h to %h issued over an outstanding write", ar_first, ar_last);
        a_ar_id_free :
        assert (m_axi_arid >= 4'd12 || !id_busy(m_axi_arid, 1'b0))
        else $error("read id %0d reused while outstanding", m_axi_arid);
      end
      if (m_axi_bvalid && m_axi_bready) begin
        index = oldest(m_axi_bid, 1'b1);
        a_b_expected :
        assert (index >= 0)
        else $error("write response for idle id %0d", m_axi_bid);
        if (index >= 0) txn_q.delete(index);
      end
      if (m_axi_rvalid && m_axi_rready) begin
        index = oldest(m_axi_rid, 1'b0);
        a_r_expected :
        assert (index >= 0)
        else $error("read data for idle id %0d", m_axi_rid);
        if (index >= 0 && m_axi_rlast) txn_q.delete(index);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        txn_q.push_back('{id: m_axi_awid, write: 1'b1, first: aw_first, last: aw_last});
      end
      if (m_axi_arvalid && m_axi_arready) begin
        txn_q.push_back('{id: m_axi_arid, write: 1'b0, first: ar_first, last: ar_last});
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_count_q.push_back(w_beats + 1);
          w_beats <= 0;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      if (aw_len_q.size() != 0 && w_count_q.size() != 0) begin
        a_wlast :
        assert (aw_len_q[0] == w_count_q[0])
        else $error("write burst of %0d beats ended after %0d", aw_len_q[0], w_count_q[0]);
        void'(aw_len_q.pop_front());
        void'(w_count_q.pop_front());
      end
    end
  end

  a_w_burst_len :
  assert property (m_axi_wvalid |-> w_beats < 16);

  // ==========================================================================
  // One response per request on the mesh
  // ==========================================================================
  // A source never reuses a tag that is outstanding, so each tile request is
  // marked at its head flit and cleared by the tail of its response.
  logic      [63:0][31:0] pending;
  req_head_t              req_hd;
  logic      [ 5:0]       req_src;
  logic      [ 5:0]       rsp_src;
  logic      [ 3:0]       rsp_mid;
  int                     credit_count[2];

  assign req_hd  = req_head_t'(req_payload.data);
  assign req_src = req_hd.src;
  assign rsp_src = rsp_dst;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending         <= '0;
      rsp_mid         <= '0;
      credit_count[0] <= int'(VC_DEPTH);
      credit_count[1] <= int'(VC_DEPTH);
    end else begin
      if (req_valid && req_head) begin
        a_tag_unique :
        assert (!pending[req_src][req_hd.tag])
        else $error("request from %0d reuses tag %0d", req_src, req_hd.tag);
      end
      if (rsp_valid && rsp_tail) begin
        a_rsp_has_req :
        assert (pending[rsp_src][rsp_payload.tag])
        else $error("response to %0d tag %0d without a request", rsp_src, rsp_payload.tag);
      end
      for (int unsigned s = 0; s < 64; s++) begin
        for (int unsigned t = 0; t < 32; t++) begin
          if (req_valid && req_head && req_src == 6'(s) && req_hd.tag == 5'(t)) begin
            pending[s][t] <= 1'b1;
          end else if (rsp_valid && rsp_tail && rsp_src == 6'(s) && rsp_payload.tag == 5'(t)) begin
            pending[s][t] <= 1'b0;
          end
        end
      end

      // Packets stay whole on their VC and never exceed the credits
      if (rsp_valid) begin
        a_rsp_framing :
        assert (rsp_head != rsp_mid[rsp_vc])
        else $error("response flit framing broken on VC %0d", rsp_vc);
        a_rsp_credit :
        assert (credit_count[rsp_vc] > 0)
        else $error("response flit sent without credit on VC %0d", rsp_vc);
        rsp_mid[rsp_vc] <= !rsp_tail;
      end
      for (int unsigned v = 0; v < 2; v++) begin
        credit_count[v] <= credit_count[v] + int'(rsp_credit[v])
                           - int'(rsp_valid && rsp_vc == 1'(v));
      end
    end
  end

  // The request buffers never overflow
  a_req_no_overflow :
  assert property ((req_push & ~req_push_ready) == '0);

  // Beats of a multi-flit response count up from zero
  a_rsp_beats :
  assert property (rsp_valid && rsp_head && !rsp_tail |-> rsp_payload.beat == 2'd0);

  // ==========================================================================
  // DMA tags and holds
  // ==========================================================================
  logic      [31:0] dma_pending;
  req_head_t        dma_hd;

  assign dma_hd = req_head_t'(dma_req_payload.data);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dma_pending <= '0;
    end else begin
      if (dma_req_valid && dma_req_head) begin
        a_dma_tag_unique :
        assert (!dma_pending[dma_hd.tag])
        else $error("DMA request reuses tag %0d", dma_hd.tag);
      end
      if (dma_rsp_valid && dma_rsp_tail) begin
        a_dma_rsp_has_req :
        assert (dma_pending[dma_rsp_payload.tag])
        else $error("DMA response for tag %0d without a request", dma_rsp_payload.tag);
      end
      for (int unsigned t = 0; t < 32; t++) begin
        if (dma_req_valid && dma_req_head && dma_hd.tag == 5'(t)) begin
          dma_pending[t] <= 1'b1;
        end else if (dma_rsp_valid && dma_rsp_tail && dma_rsp_payload.tag == 5'(t)) begin
          dma_pending[t] <= 1'b0;
        end
      end
    end
  end

  // The port registers the hold, so a channel can still take one step in
  // the first cycle of a hold and must not report idle in that cycle
  logic [3:0] dma_hold_seen;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dma_hold_seen <= '0;
    end else begin
      dma_hold_seen <= dma_hold;
    end
  end

  a_dma_no_held_start :
  assert property (dma_step_take |-> !dma_hold_seen[dma_step_chan]);

  a_dma_idle_final :
  assert property (dma_step_take |-> !(dma_hold[dma_step_chan] && dma_idle[dma_step_chan]))
  else $error("DMA channel %0d takes a step while it reports idle under a hold", dma_step_chan);

  // Every R beat and B response of a DMA ID finds exactly one waiting slot
  a_dma_r_slot :
  assert property (dma_r_beat |-> $onehot(dma_r_slot));
  a_dma_b_slot :
  assert property (dma_b_resp |-> $onehot(dma_b_slot));

  // ==========================================================================
  // AXI4-Lite
  // ==========================================================================
  int unsigned axil_aw;
  int unsigned axil_w;
  int unsigned axil_b;
  int unsigned axil_ar;
  int unsigned axil_r;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      axil_aw <= 0;
      axil_w  <= 0;
      axil_b  <= 0;
      axil_ar <= 0;
      axil_r  <= 0;
    end else begin
      axil_aw <= axil_aw + int'(s_axil_awvalid && s_axil_awready);
      axil_w  <= axil_w + int'(s_axil_wvalid && s_axil_wready);
      axil_b  <= axil_b + int'(s_axil_bvalid && s_axil_bready);
      axil_ar <= axil_ar + int'(s_axil_arvalid && s_axil_arready);
      axil_r  <= axil_r + int'(s_axil_rvalid && s_axil_rready);
    end
  end

  a_axil_b_owed :
  assert property (s_axil_bvalid |-> axil_aw > axil_b && axil_w > axil_b);
  a_axil_r_owed :
  assert property (s_axil_rvalid |-> axil_ar > axil_r);
  // One access held and one executing or answering per channel
  a_axil_two_writes :
  assert property (axil_aw <= axil_b + 2 && axil_w <= axil_b + 2);
  a_axil_two_reads :
  assert property (axil_ar <= axil_r + 2);
  a_axil_b_stable :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_axil_r_stable :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));

  // ==========================================================================
  // DMA burst buffer
  // ==========================================================================
  a_dma_rsp_room :
  assert property ((dma_buf_push & ~dma_buf_push_ready) == '0)
  else $error("DMA bank response arrived at a full buffer");
  a_dma_buf_one_access :
  assert property ($onehot0({dma_buf_r_write, dma_buf_rsp_write, dma_buf_tx_read, dma_buf_w_read}))
  else $error("two accesses to the DMA buffer in one cycle");
  a_dma_wq_bound :
  assert property (int'(dma_buf_wq_count) + int'(dma_buf_w_inflight) <= 2)
  else $error("DMA W queue overrun");

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_dma_rsp_wait :
  cover property (dma_buf_r_write && (dma_buf_push != '0));
  c_read_burst :
  cover property (m_axi_arvalid && m_axi_arready && m_axi_arlen == 8'd1);
  c_write_burst :
  cover property (m_axi_awvalid && m_axi_awready && m_axi_awlen == 8'd1);
  c_rsp_vc1 :
  cover property (rsp_valid && rsp_vc);

endmodule

bind jv_sys_port jv_sys_port_chk u_sys_port_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_awid     (m_axi_awid),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_awsize   (m_axi_awsize),
    .m_axi_awburst  (m_axi_awburst),
    .m_axi_awcache  (m_axi_awcache),
    .m_axi_awprot   (m_axi_awprot),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_wready   (m_axi_wready),
    .m_axi_wdata    (m_axi_wdata),
    .m_axi_wstrb    (m_axi_wstrb),
    .m_axi_wlast    (m_axi_wlast),
    .m_axi_bvalid   (m_axi_bvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_bid      (m_axi_bid),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_rlast    (m_axi_rlast),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .req_valid      (req_in.valid),
    .req_head       (req_in.head),
    .req_payload    (req_in.payload),
    .req_credit     (req_in.credit),
    .req_push       (u_req_rx.buf_push),
    .req_push_ready (u_req_rx.buf_push_ready),
    .rsp_valid      (rsp_out.valid),
    .rsp_vc         (rsp_out.vc),
    .rsp_head       (rsp_out.head),
    .rsp_tail       (rsp_out.tail),
    .rsp_dst        (rsp_out.dst),
    .rsp_payload    (rsp_out.payload),
    .rsp_credit     (rsp_out.credit),
    .dma_req_valid  (req_out.valid),
    .dma_req_head   (req_out.head),
    .dma_req_payload(req_out.payload),
    .dma_rsp_valid  (rsp_in.valid),
    .dma_rsp_tail   (rsp_in.tail),
    .dma_rsp_payload(rsp_in.payload),
    .dma_step_take  (u_dma_regs.step_take),
    .dma_step_chan  (u_dma_regs.pick),
    .dma_hold       (ctrl.dma_hold),
    .dma_idle       (ctrl.dma_idle),
    .dma_r_beat     (u_dma_move.r_dma),
    .dma_r_slot     (u_dma_move.r_hit),
    .dma_b_resp     (u_dma_move.b_dma),
    .dma_b_slot     (u_dma_move.b_hit),
    .dma_buf_push      (u_dma_move.u_bank.fifo_push),
    .dma_buf_push_ready(u_dma_move.u_bank.fifo_push_ready),
    .dma_buf_r_write   (u_dma_move.u_bank.r_write_q),
    .dma_buf_rsp_write (u_dma_move.u_bank.rsp_write),
    .dma_buf_tx_read   (u_dma_move.u_bank.tx_read),
    .dma_buf_w_read    (u_dma_move.u_bank.w_read),
    .dma_buf_wq_count  (u_dma_move.u_bank.wq_count_q),
    .dma_buf_w_inflight(u_dma_move.u_bank.w_inflight_q)
);
