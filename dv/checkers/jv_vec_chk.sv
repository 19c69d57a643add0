// ============================================================================
// jv_vec_chk.sv : Bound assertions for jv_vec
// ============================================================================

module jv_vec_chk
  import jv_vec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lane issue and write-back
    input logic                          issue_valid,
    input logic                          issue_ready,
    input logic [ VREG_W-1:0]            issue_d_reg,
    input logic                          issue_merge,
    input logic [N_LANES-1:0]            lane_ready,
    input logic [N_LANES-1:0]            lane_wb_valid,
    input logic [N_LANES-1:0][VID_W-1:0] lane_wb_id,
    input logic [N_LANES-1:0]            lane_wb_last,

    // External VRF writes
    input logic              ld_wr_en,
    input logic [VREG_W-1:0] ld_wr_reg,
    input logic              xl_wr_en,
    input logic [VREG_W-1:0] xl_wr_reg,
    input logic              save_wr_en,

    // Load-store grants
    input logic lw_req,
    input logic lw_light,
    input logic lw_wait,
    input logic lw_gnt,
    input logic sr_req,
    input logic sr_gnt,
    input logic ix_req,
    input logic ix_gnt,

    // Dispatch and scoreboard
    input logic                disp_valid,
    input logic                disp_ready,
    input logic                disp_idle,
    input logic                disp_bus_err,
    input logic                disp_bus_err_store,
    input logic                disp_bus_err_more,
    input logic                lsu_bus_err,
    input logic                lsu_bus_err_store,
    input logic                lsu_bus_err_more,
    input logic                alloc,
    input logic [   VID_W-1:0] alloc_id,
    input logic [SB_DEPTH-1:0] entry_valid,
    input logic [SB_DEPTH-1:0] retire,

    // Operand queue heads against the scoreboard entries
    input logic [jv_vseq_pkg::SB_ENTRIES-1:0]                              sb_held,
    input logic [jv_vseq_pkg::SB_ENTRIES-1:0]                              sb_issued,
    input logic [jv_vseq_pkg::SB_ENTRIES-1:0][jv_vseq_pkg::SB_ENTRIES-1:0] sb_older,
    input logic [jv_vseq_pkg::SB_ENTRIES-1:0]                              sb_arith,
    input logic [jv_vseq_pkg::SB_ENTRIES-1:0]                              sb_mem,
    input logic [jv_vseq_pkg::SB_ENTRIES-1:0][                  VID_W-1:0] sb_owner,
    input logic                                                            arith_ops_valid,
    input logic [                  VID_W-1:0]                              arith_head_id,
    input logic [                       31:0]                              arith_head_key,
    input logic [                       31:0]                              arith_sel_key,
    input logic                                                            mem_ops_valid,
    input logic [                  VID_W-1:0]                              mem_head_id,
    input logic [                        9:0]                              mem_head_key,
    input logic [                        9:0]                              mem_sel_key
);

  localparam int unsigned SB_ENTRIES = jv_vseq_pkg::SB_ENTRIES;
  localparam int unsigned ENTRY_W = jv_vseq_pkg::ENTRY_W;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Lanes agree
  // ==========================================================================
  for (genvar l = 1; l < N_LANES; l++) begin : g_lane
    a_lane_ready :
    assert property (lane_ready[l] == lane_ready[0]);
    a_lane_wb :
    assert property (lane_wb_valid[l] == lane_wb_valid[0]);
    a_lane_wb_tag :
    assert property (lane_wb_valid[0] |-> (lane_wb_id[l] == lane_wb_id[0]) &&
                                          (lane_wb_last[l] == lane_wb_last[0]));
  end

  // ==========================================================================
  // One write per register and cycle
  // ==========================================================================
  // Destinations of issued micro-ops, written back in issue order
  localparam int unsigned PEND = 16;

  logic [      VREG_W-1:0] pend_reg     [PEND];
  logic [        PEND-1:0] pend_merge;
  logic [$clog2(PEND)-1:0] pend_wr;
  logic [$clog2(PEND)-1:0] pend_rd;
  logic [  $clog2(PEND):0] pend_count;
  logic                    arith_wr_en;
  logic [      VREG_W-1:0] arith_wr_reg;

  assign arith_wr_en  = lane_wb_valid[0];
  assign arith_wr_reg = pend_reg[pend_rd];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pend_wr    <= '0;
      pend_rd    <= '0;
      pend_count <= '0;
    end else begin
      if (issue_valid && issue_ready) begin
        pend_reg[pend_wr]   <= issue_d_reg;
        pend_merge[pend_wr] <= issue_merge;
        pend_wr             <= pend_wr + 1'b1;
      end
      if (arith_wr_en) pend_rd <= pend_rd + 1'b1;
      pend_count <= pend_count + ($clog2(
          PEND
      ) + 1)'(issue_valid && issue_ready) - ($clog2(
          PEND
      ) + 1)'(arith_wr_en);
    end
  end

  a_wb_issued :
  assert property (arith_wr_en |-> pend_count != '0);
  a_arith_ld :
  assert property (arith_wr_en && ld_wr_en |-> arith_wr_reg != ld_wr_reg);
  a_arith_xl :
  assert property (arith_wr_en && xl_wr_en |-> arith_wr_reg != xl_wr_reg);
  a_ld_xl :
  assert property (ld_wr_en && xl_wr_en |-> ld_wr_reg != xl_wr_reg);

  // ==========================================================================
  // Save slots
  // ==========================================================================
  // No slot is rewritten while a merging micro-op is issued or in the lanes
  logic merge_in_lanes;

  always_comb begin
    merge_in_lanes = 1'b0;
    for (int unsigned k = 0; k < PEND; k++) begin
      logic [$clog2(PEND)-1:0] age;
      age = ($clog2(PEND))'(k) - pend_rd;
      if (pend_merge[k] && ({1'b0, age} < pend_count)) merge_in_lanes = 1'b1;
    end
  end

  a_save_idle :
  assert property (save_wr_en |-> !merge_in_lanes && !(issue_valid && issue_merge));

  // ==========================================================================
  // Grants
  // ==========================================================================
  // Index and store data grants answer the name of the cycle before, and a
  // load write grant that of a write named then or refused before.
  a_lw_gnt :
  assert property (lw_gnt |-> $past(lw_req) || $past(lw_wait));
  a_sr_gnt :
  assert property (sr_gnt |-> $past(sr_req));
  a_ix_gnt :
  assert property (ix_gnt |-> $past(ix_req));
  a_lw_light_gnt :
  assert property (lw_req && lw_light && !lw_wait |=> lw_gnt);

  // ==========================================================================
  // Identifiers and completion
  // ==========================================================================
  logic [VID_W-1:0] next_id;
  logic [     31:0] accepted;
  logic [     31:0] finished;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_id  <= '0;
      accepted <= '0;
      finished <= '0;
    end else begin
      if (alloc) next_id <= next_id + 1'b1;
      accepted <= accepted + 32'(disp_valid && disp_ready);
      finished <= finished + 32'($countones(retire));
    end
  end

  // Ids go out in dispatch order and only to a free entry
  a_alloc_order :
  assert property (alloc |-> alloc_id == next_id);
  a_alloc_free :
  assert property (alloc |-> !entry_valid[alloc_id]);

  // An entry retires once, and only while in flight
  a_retire_valid :
  assert property ((retire & ~entry_valid) == '0);

  for (genvar e = 0; e < SB_DEPTH; e++) begin : g_entry
    a_retire_once :
    assert property (retire[e] |=> !entry_valid[e]);
  end

  // ==========================================================================
  // Operand queue heads
  // ==========================================================================
  // The sequencer issues from the head of each queue, which must be the
  // oldest held and unissued entry of its group
  logic [SB_ENTRIES-1:0] arith_pend;
  logic [SB_ENTRIES-1:0] mem_pend;
  logic [SB_ENTRIES-1:0] arith_oldest;
  logic [SB_ENTRIES-1:0] mem_oldest;
  logic [   ENTRY_W-1:0] arith_head_entry;
  logic [   ENTRY_W-1:0] mem_head_entry;

  assign arith_pend       = sb_held & ~sb_issued & sb_arith;
  assign mem_pend         = sb_held & ~sb_issued & sb_mem;
  assign arith_head_entry = ENTRY_W'(arith_head_id);
  assign mem_head_entry   = ENTRY_W'(mem_head_id);

  always_comb begin
    for (int unsigned e = 0; e < SB_ENTRIES; e++) begin
      logic [SB_ENTRIES-1:0] ahead;
      for (int unsigned k = 0; k < SB_ENTRIES; k++) ahead[k] = sb_older[k][e];
      arith_oldest[e] = arith_pend[e] && ((ahead & arith_pend) == '0);
      mem_oldest[e]   = mem_pend[e] && ((ahead & mem_pend) == '0);
    end
  end

  a_arith_ops_any :
  assert property (arith_ops_valid == (arith_pend != '0));
  a_arith_ops_head :
  assert property (arith_ops_valid |-> arith_oldest[arith_head_entry] &&
                                       (sb_owner[arith_head_entry] == arith_head_id) &&
                                       (arith_head_key == arith_sel_key));
  a_mem_ops_any :
  assert property (mem_ops_valid == (mem_pend != '0));
  a_mem_ops_head :
  assert property (mem_ops_valid |-> mem_oldest[mem_head_entry] &&
                                     (sb_owner[mem_head_entry] == mem_head_id) &&
                                     (mem_head_key == mem_sel_key));

  // Every accepted instruction has completed when the unit reports idle
  a_idle_complete :
  assert property (disp_idle |-> accepted == finished);

  // ==========================================================================
  // Bus errors to the core
  // ==========================================================================
  // The flags pass one register, and a pending error holds idle low
  a_bus_err_registered :
  assert property ({disp_bus_err, disp_bus_err_store, disp_bus_err_more} ==
                   $past({lsu_bus_err, lsu_bus_err_store, lsu_bus_err_more}));

  a_bus_err_store_flagged :
  assert property (disp_bus_err_store |-> disp_bus_err);

  a_bus_err_more_flagged :
  assert property (disp_bus_err_more |-> disp_bus_err);

  a_bus_err_not_idle :
  assert property (disp_bus_err |-> !disp_idle);

endmodule

bind jv_vec jv_vec_chk u_vec_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .issue_valid(arith.valid),
    .issue_ready(arith.ready),
    .issue_merge(arith.uop.merge),
    .issue_d_reg(arith.uop.d_reg),
    .lane_ready({
      lane_arith[3].ready, lane_arith[2].ready, lane_arith[1].ready, lane_arith[0].ready
    }),
    .lane_wb_valid({
      lane_arith[3].wb_valid, lane_arith[2].wb_valid, lane_arith[1].wb_valid, lane_arith[0].wb_valid
    }),
    .lane_wb_id({
      lane_arith[3].wb_id, lane_arith[2].wb_id, lane_arith[1].wb_id, lane_arith[0].wb_id
    }),
    .lane_wb_last({
      lane_arith[3].wb_last, lane_arith[2].wb_last, lane_arith[1].wb_last, lane_arith[0].wb_last
    }),
    .ld_wr_en(vlsu_ld.wr_en),
    .ld_wr_reg(vlsu_ld.wr_reg),
    .xl_wr_en(vxl.wr_en),
    .xl_wr_reg(vxl.wr_reg),
    .save_wr_en(vsave.wr_en),
    .lw_req(vmem.lw_req),
    .lw_light(vmem.lw_light),
    .lw_wait(u_vseq.u_mem.lw_wait),
    .lw_gnt(vmem.lw_gnt),
    .sr_req(vmem.sr_req),
    .sr_gnt(vmem.sr_gnt),
    .ix_req(vmem.ix_req),
    .ix_gnt(vmem.ix_gnt),
    .disp_valid(disp.valid),
    .disp_ready(disp.ready),
    .disp_idle(disp.idle),
    .disp_bus_err(disp.bus_err),
    .disp_bus_err_store(disp.bus_err_store),
    .disp_bus_err_more(disp.bus_err_more),
    .lsu_bus_err(vmem.bus_err),
    .lsu_bus_err_store(vmem.bus_err_store),
    .lsu_bus_err_more(vmem.bus_err_more),
    .alloc(u_vseq.alloc),
    .alloc_id(u_vseq.alloc_id),
    .entry_valid(u_vseq.entry_valid),
    .retire(u_vseq.u_sb.retire),
    .sb_held(u_vseq.u_sb.held_q),
    .sb_issued(u_vseq.u_sb.issued_q),
    .sb_older({
      u_vseq.u_sb.older_q[7],
      u_vseq.u_sb.older_q[6],
      u_vseq.u_sb.older_q[5],
      u_vseq.u_sb.older_q[4],
      u_vseq.u_sb.older_q[3],
      u_vseq.u_sb.older_q[2],
      u_vseq.u_sb.older_q[1],
      u_vseq.u_sb.older_q[0]
    }),
    .sb_arith({
      u_vseq.u_sb.instr_q[7].cls inside {jv_vseq_pkg::CL_ARITH, jv_vseq_pkg::CL_XL},
      u_vseq.u_sb.instr_q[6].cls inside {jv_vseq_pkg::CL_ARITH, jv_vseq_pkg::CL_XL},
      u_vseq.u_sb.instr_q[5].cls inside {jv_vseq_pkg::CL_ARITH, jv_vseq_pkg::CL_XL},
      u_vseq.u_sb.instr_q[4].cls inside {jv_vseq_pkg::CL_ARITH, jv_vseq_pkg::CL_XL},
      u_vseq.u_sb.instr_q[3].cls inside {jv_vseq_pkg::CL_ARITH, jv_vseq_pkg::CL_XL},
      u_vseq.u_sb.instr_q[2].cls inside {jv_vseq_pkg::CL_ARITH, jv_vseq_pkg::CL_XL},
      u_vseq.u_sb.instr_q[1].cls inside {jv_vseq_pkg::CL_ARITH, jv_vseq_pkg::CL_XL},
      u_vseq.u_sb.instr_q[0].cls inside {jv_vseq_pkg::CL_ARITH, jv_vseq_pkg::CL_XL}
    }),
    .sb_mem({
      u_vseq.u_sb.instr_q[7].cls inside {jv_vseq_pkg::CL_LOAD, jv_vseq_pkg::CL_STORE},
      u_vseq.u_sb.instr_q[6].cls inside {jv_vseq_pkg::CL_LOAD, jv_vseq_pkg::CL_STORE},
      u_vseq.u_sb.instr_q[5].cls inside {jv_vseq_pkg::CL_LOAD, jv_vseq_pkg::CL_STORE},
      u_vseq.u_sb.instr_q[4].cls inside {jv_vseq_pkg::CL_LOAD, jv_vseq_pkg::CL_STORE},
      u_vseq.u_sb.instr_q[3].cls inside {jv_vseq_pkg::CL_LOAD, jv_vseq_pkg::CL_STORE},
      u_vseq.u_sb.instr_q[2].cls inside {jv_vseq_pkg::CL_LOAD, jv_vseq_pkg::CL_STORE},
      u_vseq.u_sb.instr_q[1].cls inside {jv_vseq_pkg::CL_LOAD, jv_vseq_pkg::CL_STORE},
      u_vseq.u_sb.instr_q[0].cls inside {jv_vseq_pkg::CL_LOAD, jv_vseq_pkg::CL_STORE}
    }),
    .sb_owner({
      u_vseq.u_sb.owner_q[7],
      u_vseq.u_sb.owner_q[6],
      u_vseq.u_sb.owner_q[5],
      u_vseq.u_sb.owner_q[4],
      u_vseq.u_sb.owner_q[3],
      u_vseq.u_sb.owner_q[2],
      u_vseq.u_sb.owner_q[1],
      u_vseq.u_sb.owner_q[0]
    }),
    .arith_ops_valid(u_vseq.arith_sel_valid),
    .arith_head_id(u_vseq.arith_sel),
    .arith_head_key({
      u_vseq.arith_head.cls, u_vseq.arith_head.src1, u_vseq.arith_head.src2, u_vseq.arith_head.dst
    }),
    .arith_sel_key({
      u_vseq.entry[u_vseq.arith_entry].cls,
      u_vseq.entry[u_vseq.arith_entry].src1,
      u_vseq.entry[u_vseq.arith_entry].src2,
      u_vseq.entry[u_vseq.arith_entry].dst
    }),
    .mem_ops_valid(u_vseq.mem_sel_valid),
    .mem_head_id(u_vseq.mem_sel),
    .mem_head_key({u_vseq.mem_head.vd, u_vseq.mem_head.vs2}),
    .mem_sel_key({
      u_vseq.entry[u_vseq.mem_sel[jv_vseq_pkg::ENTRY_W-1:0]].cls == jv_vseq_pkg::CL_STORE ?
          u_vseq.entry[u_vseq.mem_sel[jv_vseq_pkg::ENTRY_W-1:0]].srcd.base : u_vseq.entry[u_vseq.mem_sel[jv_vseq_pkg::ENTRY_W-1:0]].dst.base,
      u_vseq.entry[u_vseq.mem_sel[jv_vseq_pkg::ENTRY_W-1:0]].src2.base
    })
);
