// ============================================================================
// jv_vec_trace.sv : Vector retirement trace in the Spike commit-log format
// ============================================================================

module jv_vec_trace
  import jv_vec_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic [VLEN-1:0] v0,

    jv_varith_if.mon arith,
    jv_vrf_if.mon    vlsu_ld,
    jv_vrf_if.mon    vxl,
    jv_vmem_if.mon   vmem,
    jv_vxl_if.mon    vxlc,

    // Dispatch from the tile's vdisp instance
    input logic        disp_valid,
    input logic        disp_ready,
    input logic [31:0] disp_instr,
    input logic [63:0] disp_pc,
    input logic [63:0] disp_vtype,
    input logic [63:0] disp_vl,
    input logic [63:0] disp_vstart,
    input logic        disp_priv_m,
    input logic        disp_idle,

    // Scoreboard retirement, one bit per id
    input logic [SB_DEPTH-1:0] retire
);

  // ==========================================================================
  // Records
  // ==========================================================================
  // One record per dispatched instruction, indexed by its scoreboard id. A
  // register written by the instruction is captured after each of its
  // writes, in memory byte order. Bits not written since reset are unknown
  // and printed as '?'.
  typedef struct {
    logic               valid;
    logic               done;
    logic               faulted;
    logic               trimmed;
    logic [31:0]        instr;
    logic [63:0]        pc;
    logic [63:0]        vtype;
    logic [63:0]        vl;
    logic [63:0]        vstart;
    logic [1:0]         priv;
    logic [N_VREGS-1:0] written;
  } record_t;

  record_t                      rec         [SB_DEPTH];
  logic            [  VLEN-1:0] value       [SB_DEPTH] [N_VREGS];
  logic            [  VLEN-1:0] known       [SB_DEPTH] [N_VREGS];
  logic            [  VLEN-1:0] arch        [ N_VREGS];
  logic            [  VLEN-1:0] arch_ok     [ N_VREGS];
  vmem_cmd_t                    mem_cmd     [SB_DEPTH];

  longint unsigned              dispatched;
  longint unsigned              emitted;
  int                           fd;
  int                           events;
  bit                           enabled;
  int                           hart;
  string                        dir;

  // Loop bounds are variables set once, so that Verilator keeps the loops
  // rolled. Unrolled over every bit they made this monitor the largest
  // function of the array build.
  int unsigned                  vlen_bits;
  int unsigned                  vlen_bytes;
  int unsigned                  vlen_digits;
  int unsigned                  reg_count;

  // Arithmetic micro-ops in flight between issue and write-back, with v0 as
  // it was at issue
  lane_uop_t                    uop_queue   [       $];
  logic            [  VLEN-1:0] uop_v0      [       $];
  logic            [ VID_W-1:0] chk_ids     [       $];
  vxl_cmd_t                     xl_cmd;
  logic                         xl_busy;

  // Arithmetic writes at the lanes' VRF ports, noted half a cycle ahead of
  // the edge that writes them
  logic                         lane_wr_en  [ N_LANES];
  logic            [VREG_W-1:0] lane_wr_reg [ N_LANES];
  logic            [LANE_W-1:0] lane_wr_data[ N_LANES];
  logic            [LANE_W-1:0] lane_wr_bits[ N_LANES];
  longint unsigned              lane_notes  [ N_LANES];

  // ==========================================================================
  // Layout
  // ==========================================================================
  function automatic int unsigned width_of(ew_e ew);
    case (ew)
      EW_8:    return 8;
      EW_16:   return 16;
      EW_32:   return 32;
      EW_64:   return 64;
      default: return 1;
    endcase
  endfunction

  function automatic ew_e double_of(ew_e ew);
    case (ew)
      EW_8:    return EW_16;
      EW_16:   return EW_32;
      default: return EW_64;
    endcase
  endfunction

  // Memory bit of lane-order bit i at width w: lane i / 64, element
  // 4 (p / w) + lane with p = i mod 64, bit p mod w. At EW_1 this is mask bit
  // 4 p + lane.
  function automatic int unsigned memory_bit(int unsigned i, int unsigned w);
    int unsigned lane, p;
    lane = i / LANE_W;
    p    = i % LANE_W;
    return (4 * (p / w) + lane) * w + (p % w);
  endfunction

  function automatic logic [VLEN-1:0] to_memory(logic [VLEN-1:0] lanes, int unsigned w);
    logic [VLEN-1:0] memory;
    memory = '0;
    for (int unsigned i = 0; i < vlen_bits; i++) memory[memory_bit(i, w)] = lanes[i];
    return memory;
  endfunction

  function automatic logic [VLEN-1:0] byte_mask(logic [VLENB-1:0] be);
    logic [VLEN-1:0] mask;
    mask = '0;
    for (int unsigned b = 0; b < vlen_bytes; b++) begin
      if (be[b]) mask |= VLEN'(8'hFF) << (8 * b);
    end
    return mask;
  endfunction

  // Applies a lane-order write with bit enables to the architectural copy
  // and, for an instruction's own write, to its record
  function automatic void apply_write(int id, logic [VREG_W-1:0] register, logic [VLEN-1:0] data,
                                      logic [VLEN-1:0] bits, ew_e ew, bit own);
    logic [VLEN-1:0] mask;
    mask              = to_memory(bits, width_of(ew));
    arch[register]    = (arch[register] & ~mask) | (to_memory(data, width_of(ew)) & mask);
    arch_ok[register] = arch_ok[register] | mask;
    if (own && bits != '0) capture(id, register);
  endfunction

  function automatic void capture(int id, logic [VREG_W-1:0] register);
    if (!rec[id].valid) begin
      $error("jv_vec_trace: write to v%0d for id %0d with no instruction", register, id);
      return;
    end
    rec[id].written[register] = 1'b1;
    value[id][register]       = arch[register];
    known[id][register]       = arch_ok[register];
  endfunction

  // Called by the write tap of each lane before the clock edge
  function automatic void note_lane_write(int lane, logic wr_en, logic [VREG_W-1:0] wr_reg,
                                          logic [LANE_W-1:0] wr_data, logic [LANE_W-1:0] wr_bits);
    lane_wr_en[lane]   = wr_en;
    lane_wr_reg[lane]  = wr_reg;
    lane_wr_data[lane] = wr_data;
    lane_wr_bits[lane] = wr_bits;
    lane_notes[lane]++;
  endfunction

  function automatic ew_e written_width(lane_uop_t u);
    case (u.d_w)
      OW_WIDE: return double_of(u.sew);
      OW_MASK: return EW_1;
      default: return u.sew;
    endcase
  endfunction

  // Applies the lane writes of one arithmetic write-back. The register is
  // recorded as written when the micro-op has an active element, which is
  // when Spike logs it.
  function automatic void apply_uop(lane_uop_t u, logic [VLEN-1:0] v0_word);
    int unsigned aw, slots, e;
    bit any;
    logic [VLEN-1:0] data, bits;
    aw    = width_of(u.act_w);
    slots = LANE_W / aw;
    any   = 1'b0;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      for (int unsigned k = 0; k < slots; k++) begin
        e = int'(u.elem0) + 4 * k + l;
        if (e < int'(u.vstart) || e >= int'(u.vl)) continue;
        if (!u.vm && !u.mask_operand && !v0_word[LANE_W*l+e/4]) continue;
        any = 1'b1;
      end
    end

    data = '0;
    bits = '0;
    for (int unsigned l = 0; l < N_LANES; l++) begin
      if (lane_notes[l] == 0) begin
        $fatal(1, "jv_vec_trace: no write tap reports lane %0d", l);
      end
      if (!lane_wr_en[l]) begin
        $error("jv_vec_trace: write-back of id %0d without a write in lane %0d", u.id, l);
        continue;
      end
      if (lane_wr_bits[l] != '0 && lane_wr_reg[l] != u.d_reg) begin
        $error("jv_vec_trace: lane %0d writes v%0d, micro-op of id %0d has v%0d", l,
               lane_wr_reg[l], u.id, u.d_reg);
      end
      data[LANE_W*l+:LANE_W] = lane_wr_data[l];
      bits[LANE_W*l+:LANE_W] = lane_wr_bits[l];
    end
    apply_write(int'(u.id), u.d_reg, data, bits, written_width(u), 1'b0);
    if (any) capture(int'(u.id), u.d_reg);
  endfunction

  // ==========================================================================
  // Output
  // ==========================================================================
  function automatic string vcfg(logic [63:0] vtype, logic [63:0] vl);
    string lmul;
    case (vtype[2:0])
      3'd0: lmul = "m1";
      3'd1: lmul = "m2";
      3'd2: lmul = "m4";
      3'd3: lmul = "m8";
      3'd5: lmul = "mf8";
      3'd6: lmul = "mf4";
      default: lmul = "mf2";
    endcase
    return $sformatf("e%0d %s l%0d", 8 << vtype[5:3], lmul, vl);
  endfunction

  function automatic string hex_of(logic [VLEN-1:0] data, logic [VLEN-1:0] ok);
    string text;
    text = "0x";
    for (int n = int'(vlen_digits) - 1; n >= 0; n--) begin
      if (ok[4*n+:4] != 4'hF) text = {text, "?"};
      else text = {text, $sformatf("%h", data[4*n+:4])};
    end
    return text;
  endfunction

  function automatic void emit(int id);
    string line;
    line = $sformatf(
        "core %3d: %0d 0x%016h (0x%08h) %s vstart 0x%016h",
        hart,
        rec[id].priv,
        rec[id].pc,
        rec[id].instr,
        vcfg(
            rec[id].vtype, rec[id].vl
        ),
        rec[id].vstart
    );
    for (int r = 0; r < int'(reg_count); r++) begin
      if (rec[id].written[r]) begin
        line = {
          line,
          (r < 10) ? $sformatf(" v%0d  ", r) : $sformatf(" v%0d ", r),
          hex_of(value[id][r], known[id][r])
        };
      end
    end
    if (rec[id].trimmed) line = {line, $sformatf(" c3104_vl 0x%016h", rec[id].vl)};
    $fwrite(fd, "%s\n", line);
  endfunction

  // Completed records leave in dispatch order
  function automatic void drain_records();
    int id;
    while (emitted < dispatched) begin
      id = int'(emitted % 64'(SB_DEPTH));
      if (!rec[id].done) break;
      // A faulting load is printed only if it wrote a register, and a faulting
      // store always, because Spike logs the vstart it leaves
      if (enabled && !(rec[id].faulted && rec[id].written == '0 && !mem_cmd[id].store)) emit(id);
      rec[id].valid = 1'b0;
      emitted++;
    end
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  initial begin
    string path;
    int    at;
    fd          = 0;
    events      = 0;
    vlen_bits   = VLEN;
    vlen_bytes  = VLENB;
    vlen_digits = VLEN / 4;
    reg_count   = N_VREGS;
    dispatched  = 0;
    emitted     = 0;
    xl_busy     = 1'b0;
    hart        = -1;
    enabled     = $value$plusargs("trace_dir=%s", dir);
    foreach (rec[i]) rec[i].valid = 1'b0;
    foreach (arch_ok[r]) arch_ok[r] = '0;
    foreach (lane_notes[l]) begin
      lane_notes[l] = 0;
      lane_wr_en[l] = 1'b0;
    end

    // The node index of the enclosing array instance names the hart
    path = $sformatf("%m");
    for (int i = 0; i + 7 < path.len(); i++) begin
      if (path.substr(i, i + 6) == "g_node[") begin
        at   = i + 7;
        hart = 0;
        while (at < path.len() && path[at] >= "0" && path[at] <= "9") begin
          hart = hart * 10 + int'(path[at]) - int'("0");
          at++;
        end
        break;
      end
    end
    if (enabled) begin
      if (hart < 0) $fatal(1, "jv_vec_trace: no node index in %s", path);
      fd = $fopen($sformatf("%s/rtl_vec_hart%0d.log", dir, hart), "w");
      if (fd == 0) $fatal(1, "jv_vec_trace: cannot open %s", dir);
      if ($test$plusargs("vec_trace_events")) begin
        events = $fopen($sformatf("%s/rtl_vec_events_hart%0d.log", dir, hart), "w");
      end
    end
  end

  // Optional event log for triage
  function automatic void note(string text);
    if (events != 0) $fwrite(events, "%0t %s\n", $time, text);
  endfunction

  final begin
    if (fd != 0) begin
      drain_records();
      if (emitted < dispatched) begin
        $fwrite(fd, "# %0d instructions not complete at the end\n", dispatched - emitted);
      end
      $fclose(fd);
    end
    if (events != 0) $fclose(events);
  end

  // A tile reset abandons the instructions in flight and restarts the
  // sequencer's ids at zero. The register contents are treated as unknown
  // afterwards, because the layout tags restart and a write may have been cut.
  function automatic void restart();
    if (fd != 0 && emitted < dispatched) begin
      $fwrite(fd, "# reset, %0d instructions abandoned\n", dispatched - emitted);
    end
    for (int i = 0; i < SB_DEPTH; i++) rec[i].valid = 1'b0;
    for (int unsigned r = 0; r < reg_count; r++) arch_ok[r] = '0;
    dispatched = 0;
    emitted    = 0;
    uop_queue.delete();
    uop_v0.delete();
    chk_ids.delete();
    xl_busy = 1'b0;
  endfunction

  logic              lw_granted_q;
  logic              lw_named_q;
  logic [ VID_W-1:0] lw_named_id_q;
  logic [VREG_W-1:0] lw_named_reg_q;
  logic [ VID_W-1:0] lw_id_q;
  logic [VREG_W-1:0] lw_reg_q;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      restart();
    end else begin
      int id;

      // Idle means every instruction dispatched before this cycle is done
      if (disp_idle) begin
        for (longint unsigned n = emitted; n < dispatched; n++) begin
          rec[int'(n%64'(SB_DEPTH))].done = 1'b1;
        end
      end

      // Commands and their layouts
      if (vmem.cmd_valid && vmem.cmd_ready) begin
        mem_cmd[vmem.cmd.id] = vmem.cmd;
        note($sformatf(
             "mem cmd id %0d store %0d mode %s vl %0d vstart %0d range_ok %0d",
             vmem.cmd.id,
             vmem.cmd.store,
             vmem.cmd.mode.name(),
             vmem.cmd.vl,
             vmem.cmd.vstart,
             vmem.cmd.range_ok
             ));
        if (!vmem.cmd.range_ok) chk_ids.push_back(vmem.cmd.id);
      end
      if (vxlc.cmd_valid && vxlc.cmd_ready) begin
        xl_cmd = vxlc.cmd;
        note($sformatf(
             "xl cmd id %0d op %s vd %0d vs2 %0d",
             vxlc.cmd.id,
             vxlc.cmd.op.name(),
             vxlc.cmd.vd,
             vxlc.cmd.vs2
             ));
        xl_busy = 1'b1;
      end

      // Element checks: a fault ends the instruction, a trim cuts its vl
      if (vmem.chk_valid) begin
        if (chk_ids.size() == 0) begin
          $error("jv_vec_trace: check result with no checked command");
        end else begin
          id = int'(chk_ids.pop_front());
          note($sformatf(
               "chk id %0d fault %0d trim %0d vstart %0d",
               id,
               vmem.chk_fault,
               vmem.chk_trim,
               vmem.chk_vstart
               ));
          if (vmem.chk_fault) begin
            rec[id].faulted = 1'b1;
            rec[id].done    = 1'b1;
          end
          if (vmem.chk_trim) begin
            rec[id].trimmed = 1'b1;
            rec[id].vl      = 64'(vmem.chk_vstart);
          end
        end
      end

      // Load data writes, a cycle after their grant. A refused write stays
      // named until its grant.
      if (vlsu_ld.wr_en) begin
        id = int'(lw_id_q);
        if (!lw_granted_q || lw_reg_q != vlsu_ld.wr_reg) begin
          $error("jv_vec_trace: load write to v%0d without its grant", vlsu_ld.wr_reg);
        end
        apply_write(id, vlsu_ld.wr_reg, vlsu_ld.wr_data, byte_mask(vlsu_ld.wr_be),
                    (mem_cmd[id].mode == VM_IDX_UNO || mem_cmd[id].mode == VM_IDX_ORD)
                    ? mem_cmd[id].sew : mem_cmd[id].eew,
                    1'b1);
      end

      // Cross-lane writes. A relayout keeps the value, which is checked.
      if (vxl.wr_en) begin
        if (!xl_busy) begin
          $error("jv_vec_trace: cross-lane write to v%0d with no command", vxl.wr_reg);
        end else if (xl_cmd.op == XOP_RELAYOUT) begin
          check_relayout(vxl.wr_reg, vxl.wr_data, vxl.wr_be, xl_cmd.sew);
        end else begin
          apply_write(int'(xl_cmd.id), vxl.wr_reg, vxl.wr_data, byte_mask(vxl.wr_be),
                      xl_write_width(xl_cmd), 1'b1);
        end
      end

      // Arithmetic write-back, in issue order at a fixed latency
      for (int l = 0; l < N_LANES; l++) begin
        if (lane_wr_en[l] && !arith.wb_valid) begin
          $error("jv_vec_trace: lane %0d writes v%0d with no write-back", l, lane_wr_reg[l]);
        end
      end
      if (arith.wb_valid) begin
        if (uop_queue.size() == 0) begin
          $error("jv_vec_trace: arithmetic write-back with no micro-op in flight");
        end else begin
          lane_uop_t u;
          u = uop_queue.pop_front();
          apply_uop(u, uop_v0.pop_front());
          if (u.id != arith.wb_id) begin
            $error("jv_vec_trace: write-back id %0d, oldest micro-op has id %0d", arith.wb_id,
                   u.id);
          end
          if (arith.wb_last) begin
            rec[arith.wb_id].done = 1'b1;
            note($sformatf("wb last id %0d", arith.wb_id));
          end
        end
      end
      if (arith.valid && arith.ready) begin
        uop_queue.push_back(arith.uop);
        uop_v0.push_back(v0);
      end

      // Completions
      if (vmem.done_valid) begin
        rec[vmem.done_id].done = 1'b1;
        note($sformatf("mem done id %0d", vmem.done_id));
      end
      for (int e = 0; e < SB_DEPTH; e++) begin
        if (retire[e]) begin
          rec[e].done = 1'b1;
          note($sformatf("retire id %0d", e));
        end
      end
      if (vxlc.done_valid) begin
        note($sformatf("xl done id %0d", vxlc.done_id));
        if (xl_busy && xl_cmd.op != XOP_RELAYOUT) rec[vxlc.done_id].done = 1'b1;
        xl_busy = 1'b0;
      end

      // Dispatch
      if (disp_valid && disp_ready) begin
        id = int'(dispatched % 64'(SB_DEPTH));
        if (rec[id].valid) $error("jv_vec_trace: id %0d reused before completion", id);
        rec[id].valid   = 1'b1;
        rec[id].done    = 1'b0;
        rec[id].faulted = 1'b0;
        rec[id].trimmed = 1'b0;
        rec[id].instr   = disp_instr;
        rec[id].pc      = disp_pc;
        rec[id].vtype   = disp_vtype;
        rec[id].vl      = disp_vl;
        rec[id].vstart  = disp_vstart;
        rec[id].priv    = disp_priv_m ? 2'd3 : 2'd0;
        rec[id].written = '0;
        note($sformatf(
             "dispatch id %0d pc %h instr %h vl %0d vstart %0d",
             id,
             disp_pc,
             disp_instr,
             disp_vl,
             disp_vstart
             ));
        dispatched++;
      end

      drain_records();
    end
    lw_granted_q = rst_ni && vmem.lw_gnt;
    lw_id_q      = lw_named_id_q;
    lw_reg_q     = lw_named_reg_q;
    if (!lw_named_q || vmem.lw_gnt) begin
      lw_named_id_q  = vmem.lw_id;
      lw_named_reg_q = vmem.lw_reg;
    end
    lw_named_q = rst_ni && ((lw_named_q && !vmem.lw_gnt) || vmem.lw_req);
  end
  /* verilator lint_on BLKSEQ */

  function automatic ew_e xl_write_width(vxl_cmd_t cmd);
    case (cmd.op)
      XOP_MSBF, XOP_MSIF, XOP_MSOF: return EW_1;
      XOP_MVNR:                     return cmd.from_w;
      XOP_WREDSUMU, XOP_WREDSUM:    return double_of(cmd.sew);
      default:                      return cmd.sew;
    endcase
  endfunction

  // A relayout must write back the value the register already holds
  function automatic void check_relayout(logic [VREG_W-1:0] register, logic [VLEN-1:0] data,
                                         logic [VLENB-1:0] be, ew_e ew);
    logic [VLEN-1:0] old_value, old_ok;
    old_value = arch[register];
    old_ok    = arch_ok[register];
    apply_write(0, register, data, byte_mask(be), ew, 1'b0);
    if (((old_value ^ arch[register]) & old_ok) != '0) begin
      $error("jv_vec_trace: relayout of v%0d to %s changes its value", register, ew.name());
    end
  endfunction

endmodule

bind jv_vec jv_vec_trace u_vec_trace (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .v0     (v0),
    .arith  (arith),
    .vlsu_ld(vlsu_ld),
    .vxl    (vxl),
    .vmem   (vmem),
    .vxlc   (vxlc),

    // Dispatch signals are taken one by one from the enclosing tile, since a
    // bind in this simulator cannot pass an interface by hierarchical name
    .disp_valid (jv_tile.vdisp.valid),
    .disp_ready (jv_tile.vdisp.ready),
    .disp_instr (jv_tile.vdisp.instr),
    .disp_pc    (jv_tile.vdisp.pc),
    .disp_vtype (jv_tile.vdisp.vtype),
    .disp_vl    (jv_tile.vdisp.vl),
    .disp_vstart(jv_tile.vdisp.vstart),
    .disp_priv_m(jv_tile.vdisp.priv_m),
    .disp_idle  (jv_tile.vdisp.idle),

    // Scoreboard retirement is the one completion every instruction has, a
    // no-op included, and no port shows it
    .retire(u_vseq.u_sb.retire)
);

// ============================================================================
// Lane write tap
// ============================================================================
// The lanes' arithmetic write data reaches no port of jv_vec, so a tap in
// each lane VRF hands it to the trace of its own vector unit. It reports on
// the falling edge, which keeps the order with the trace's rising-edge
// monitor fixed.
module jv_vec_write_tap
  import jv_vec_pkg::*;
(
    input logic              clk_i,
    input logic [       1:0] lane,
    input logic              wr_en,
    input logic [VREG_W-1:0] wr_reg,
    input logic [LANE_W-1:0] wr_data,
    input logic [LANE_W-1:0] wr_bits
);

  always @(negedge clk_i) begin
    jv_vec.u_vec_trace.note_lane_write(int'(lane), wr_en, wr_reg, wr_data, wr_bits);
  end

endmodule

bind jv_vlane_vrf jv_vec_write_tap u_vec_write_tap (
    .clk_i  (clk_i),
    .lane   (jv_vlane.lane_i),
    .wr_en  (wr_en_i),
    .wr_reg (wr_reg_i),
    .wr_data(wr_data_i),
    .wr_bits(wr_bits_i)
);
