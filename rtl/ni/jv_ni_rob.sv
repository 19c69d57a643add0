// ============================================================================
// jv_ni_rob.sv : Per-requester tag pool and response reorder buffer
// ============================================================================

module jv_ni_rob
  import jv_pkg::*;
  import jv_ni_pkg::*;
#(
    parameter  int unsigned TAGS       = 16,
    // Four-beat responses possible, two beats per RAM word
    parameter  bit          MULTI      = 1'b1,
    parameter  int unsigned RAM_WORDS  = 64,
    localparam int unsigned IDX_W      = (TAGS > 1) ? $clog2(TAGS) : 1,
    localparam int unsigned WORD_BEATS = MULTI ? 2 : 1,
    localparam int unsigned TAG_WORDS  = MULTI ? 2 : 1,
    localparam int unsigned RAM_W      = FLIT_DATA_W * WORD_BEATS
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation, in issue order
    output logic                 alloc_ready_o,
    output logic                 alloc_ready_next_o,
    output logic [MAX_IDX_W-1:0] alloc_idx_o,
    input  logic                 alloc_i,
    input  logic                 alloc_multi_i,

    // Completion without data (refused, error or retry)
    input logic                    local_fail_i,
    input logic    [MAX_IDX_W-1:0] local_fail_idx_i,
    input logic                    net_fail_i,
    input logic    [MAX_IDX_W-1:0] net_fail_idx_i,
    input status_e                 net_fail_status_i,

    // Response input stage
    output logic [  MAX_IDX_W-1:0] head_idx_o,
    output logic [            1:0] ret_beat_o,
    output logic                   bypass_open_o,
    output logic                   ram_free_o,
    output logic [       TAGS-1:0] multi_o,
    input  logic                   bypass_i,
    input  logic [FLIT_DATA_W-1:0] bypass_data_i,
    input  logic                   write_i,
    input  logic [  MAX_IDX_W-1:0] write_idx_i,
    input  logic                   write_word_i,
    input  logic [      RAM_W-1:0] write_data_i,

    // Requester response port
    output logic                      rsp_valid_o,
    input  logic                      rsp_ready_i,
    output status_e                   rsp_status_o,
    output logic    [            1:0] rsp_beat_o,
    output logic                      rsp_last_o,
    output logic    [FLIT_DATA_W-1:0] rsp_data_o,

    output logic idle_o
);

  // verilog_format: off
  localparam int unsigned CNT_W    = $clog2(TAGS + 1);
  localparam int unsigned OQ_DEPTH = 4;
  localparam int unsigned OQ_PTR_W = 2;
  localparam int unsigned OQ_CNT_W = 3;
  localparam int unsigned RAM_AW   = $clog2(RAM_WORDS);
  // verilog_format: on

  typedef struct packed {
    status_e    status;
    logic [1:0] beat;
    logic       last;
  } beat_meta_t;

  // ==========================================================================
  // Tag state
  // ==========================================================================
  logic    [   IDX_W-1:0]                alloc_q;
  logic    [   IDX_W-1:0]                head_q;
  logic    [   CNT_W-1:0]                count_q;
  logic    [   CNT_W-1:0]                held_q;
  logic    [    TAGS-1:0]                multi_q;
  logic    [    TAGS-1:0]                fail_q;
  status_e [    TAGS-1:0]                fail_status_q;
  logic    [    TAGS-1:0][TAG_WORDS-1:0] word_valid_q;
  logic    [         1:0]                ret_beat_q;

  logic                                  head_valid;
  logic                                  head_multi;
  logic                                  head_fail;
  logic    [         1:0]                last_beat;
  logic                                  word_sel;
  logic                                  word_ready;
  logic                                  rd_issue;
  logic    [         1:0]                rd_beats;
  logic                                  fail_emit;
  logic                                  step;
  logic    [         1:0]                step_beats;
  logic                                  done;

  logic                                  rd_inflight_q;
  logic    [         1:0]                rd_beat_q;
  logic    [         1:0]                rd_beats_q;
  logic                                  rd_last_q;

  logic    [OQ_CNT_W-1:0]                oq_count_q;
  logic                                  pop;

  function automatic logic [IDX_W-1:0] idx_next(logic [IDX_W-1:0] idx);
    return (idx == IDX_W'(TAGS - 1)) ? '0 : idx + 1'b1;
  endfunction

  // A tag is held until its last beat leaves the output queue, so a
  // requester never has more requests open than it has tags
  assign alloc_ready_o = (held_q != CNT_W'(TAGS));
  assign alloc_ready_next_o = (held_q + CNT_W'(alloc_i) - CNT_W'(pop && rsp_last_o) != CNT_W'(TAGS));
  assign alloc_idx_o = MAX_IDX_W'(alloc_q);
  assign head_idx_o = MAX_IDX_W'(head_q);
  assign ret_beat_o = ret_beat_q;
  assign multi_o = multi_q;

  assign head_valid = (count_q != '0);
  assign head_multi = MULTI && multi_q[head_q];
  assign head_fail = fail_q[head_q];
  assign last_beat = head_multi ? 2'd3 : 2'd0;
  assign word_sel = MULTI && ret_beat_q[1];
  assign word_ready = word_valid_q[head_q][word_sel];

  // ==========================================================================
  // Return scheduling
  // ==========================================================================
  // One source feeds the output queue per cycle: a RAM read returning, a
  // failed beat, or a beat bypassing the RAM. A read is issued only with room
  // for two beats, because its data lands one cycle later.
  assign rd_issue  = head_valid && !head_fail && word_ready && !rd_inflight_q
                     && (oq_count_q <= OQ_CNT_W'(OQ_DEPTH - 2));
  assign rd_beats = (head_multi && !ret_beat_q[0]) ? 2'd2 : 2'd1;
  assign fail_emit = head_valid && head_fail && !rd_inflight_q
                     && (oq_count_q != OQ_CNT_W'(OQ_DEPTH));

  assign bypass_open_o = head_valid && !head_fail && !word_ready && !rd_inflight_q
                         && (oq_count_q != OQ_CNT_W'(OQ_DEPTH));
  assign ram_free_o = !rd_issue;

  // A failed tag closes on its one error beat, whatever its burst length
  assign step = rd_issue || fail_emit || bypass_i;
  assign step_beats = rd_issue ? rd_beats : 2'd1;
  assign done = fail_emit || (step && (ret_beat_q + step_beats - 2'd1 == last_beat));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_q    <= '0;
      head_q     <= '0;
      count_q    <= '0;
      held_q     <= '0;
      ret_beat_q <= '0;
    end else begin
      if (alloc_i) begin
        alloc_q <= idx_next(alloc_q);
      end
      if (done) begin
        head_q     <= idx_next(head_q);
        ret_beat_q <= '0;
      end else if (step) begin
        ret_beat_q <= ret_beat_q + step_beats;
      end
      count_q <= count_q + CNT_W'(alloc_i) - CNT_W'(done);
      held_q  <= held_q + CNT_W'(alloc_i) - CNT_W'(pop && rsp_last_o);
    end
  end

  // Per-tag flags
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      multi_q       <= '0;
      fail_q        <= '0;
      fail_status_q <= '{default: ST_OK};
      word_valid_q  <= '0;
    end else begin
      if (alloc_i) begin
        multi_q[alloc_q]      <= MULTI && alloc_multi_i;
        fail_q[alloc_q]       <= 1'b0;
        word_valid_q[alloc_q] <= '0;
      end
      if (local_fail_i) begin
        fail_q[IDX_W'(local_fail_idx_i)]        <= 1'b1;
        fail_status_q[IDX_W'(local_fail_idx_i)] <= ST_ERR;
      end
      if (net_fail_i) begin
        fail_q[IDX_W'(net_fail_idx_i)]        <= 1'b1;
        fail_status_q[IDX_W'(net_fail_idx_i)] <= net_fail_status_i;
      end
      if (write_i) begin
        word_valid_q[IDX_W'(write_idx_i)][TAG_WORDS>1?write_word_i : 1'b0] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Reorder RAM
  // ==========================================================================
  logic              ram_en;
  logic [RAM_AW-1:0] ram_addr;
  logic [ RAM_W-1:0] ram_rdata;

  assign ram_en = rd_issue || write_i;

  always_comb begin
    if (rd_issue) begin
      ram_addr = RAM_AW'(head_q) * RAM_AW'(TAG_WORDS) + RAM_AW'(word_sel);
    end else begin
      ram_addr = RAM_AW'(IDX_W'(write_idx_i)) * RAM_AW'(TAG_WORDS)
                 + RAM_AW'(TAG_WORDS > 1 ? write_word_i : 1'b0);
    end
  end

  jv_sram_sp #(
      .WORDS(RAM_WORDS),
      .WIDTH(RAM_W)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (write_i),
      .addr_i (ram_addr),
      .wdata_i(write_data_i),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_inflight_q <= 1'b0;
      rd_beat_q     <= '0;
      rd_beats_q    <= '0;
      rd_last_q     <= 1'b0;
    end else begin
      rd_inflight_q <= rd_issue;
      if (rd_issue) begin
        rd_beat_q  <= ret_beat_q;
        rd_beats_q <= rd_beats;
        rd_last_q  <= done;
      end
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================
  logic       [OQ_DEPTH-1:0][FLIT_DATA_W-1:0] oq_data_q;
  beat_meta_t [OQ_DEPTH-1:0]                  oq_meta_q;
  logic       [OQ_PTR_W-1:0]                  oq_wr_q;
  logic       [OQ_PTR_W-1:0]                  oq_rd_q;
  logic       [         1:0]                  push_count;
  logic       [         1:0][FLIT_DATA_W-1:0] push_data;
  beat_meta_t [         1:0]                  push_meta;

  always_comb begin
    push_count = '0;
    push_data  = '0;
    push_meta  = '0;
    if (rd_inflight_q) begin
      push_count = rd_beats_q;
      for (int unsigned k = 0; k < 2; k++) begin
        push_meta[k].status = ST_OK;
        push_meta[k].beat   = rd_beat_q + 2'(k);
        push_meta[k].last   = rd_last_q && (2'(k) == rd_beats_q - 2'd1);
        if (MULTI) begin
          push_data[k] = (rd_beat_q[0] ^ 1'(k)) ? ram_rdata[RAM_W-1-:FLIT_DATA_W]
                                                : ram_rdata[FLIT_DATA_W-1:0];
        end else begin
          push_data[k] = ram_rdata[FLIT_DATA_W-1:0];
        end
      end
    end else if (fail_emit) begin
      push_count          = 2'd1;
      push_meta[0].status = fail_status_q[head_q];
      push_meta[0].beat   = ret_beat_q;
      push_meta[0].last   = 1'b1;
    end else if (bypass_i) begin
      push_count          = 2'd1;
      push_data[0]        = bypass_data_i;
      push_meta[0].status = ST_OK;
      push_meta[0].beat   = ret_beat_q;
      push_meta[0].last   = done;
    end
  end

  assign pop = rsp_valid_o && rsp_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      oq_wr_q    <= '0;
      oq_rd_q    <= '0;
      oq_count_q <= '0;
    end else begin
      oq_wr_q    <= oq_wr_q + OQ_PTR_W'(push_count);
      oq_rd_q    <= oq_rd_q + OQ_PTR_W'(pop);
      oq_count_q <= oq_count_q + OQ_CNT_W'(push_count) - OQ_CNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (push_count > 2'(k)) begin
        oq_data_q[oq_wr_q+OQ_PTR_W'(k)] <= push_data[k];
        oq_meta_q[oq_wr_q+OQ_PTR_W'(k)] <= push_meta[k];
      end
    end
  end

  assign rsp_valid_o = (oq_count_q != '0);
  assign rsp_status_o = oq_meta_q[oq_rd_q].status;
  assign rsp_beat_o = oq_meta_q[oq_rd_q].beat;
  assign rsp_last_o = oq_meta_q[oq_rd_q].last;
  assign rsp_data_o = oq_data_q[oq_rd_q];

  assign idle_o = (held_q == '0);

  // Index bits above the pool size are zero by construction
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_idx;
  assign unused_idx = ^{local_fail_idx_i, net_fail_idx_i, write_idx_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
