// ============================================================================
// tb_vlane.sv : Lane 0 fixed-point and MAC testbench
// ============================================================================

module tb_vlane;

  import jv_vec_pkg::*;
  import tb_vlane_model_pkg::*;

  localparam time CLK_PERIOD = 2.5ns;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned N_SETS = 4;
  localparam int unsigned N_DEST = 16;
  localparam int unsigned REG_A0 = 4;
  localparam int unsigned REG_B0 = 8;
  localparam int unsigned REG_D0 = 16;

  // ==========================================================================
  // Clock, reset and the lane
  // ==========================================================================
  logic clk;
  logic rst_ni;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  jv_varith_if arith ();
  jv_vrf_if #(.DATA_W(LANE_W)) vlsu_ld ();
  jv_vrf_if #(.DATA_W(LANE_W)) vlsu_st ();
  jv_vrf_if #(.DATA_W(LANE_W)) vlsu_ix ();
  jv_vrf_if #(.DATA_W(LANE_W)) vxl ();
  jv_vsave_if #(.DATA_W(LANE_W)) save ();
  logic [LANE_W-1:0] v0;

  jv_vlane dut (
      .clk_i  (clk),
      .rst_ni (rst_ni),
      .lane_i (2'd0),
      .arith  (arith),
      .vlsu_ld(vlsu_ld),
      .vlsu_st(vlsu_st),
      .vlsu_ix(vlsu_ix),
      .vxl    (vxl),
      .save   (save),
      .v0_o   (v0)
  );

  // ==========================================================================
  // Test item and shadow register file
  // ==========================================================================
  // One micro-op with its operand words. The destination's old value comes
  // from the shadow copy, so only a and b are written before issue.
  typedef struct {
    lane_uop_t         uop;
    logic [LANE_W-1:0] a_word;
    logic [LANE_W-1:0] b_word;
    logic [LANE_W-1:0] expect_word;
    bit                expect_sat;
  } item_t;

  logic        [LANE_W-1:0] shadow        [N_VREGS];
  item_t                    pending       [      $];
  item_t                    read_item;
  bit                       reading;
  item_t                    check_item;
  bit                       checking;
  int unsigned              n_items;
  int unsigned              n_errors;
  int unsigned              n_sat_items;
  string                    test_name;
  bit                       one_at_a_time;
  int unsigned              seed;

  int unsigned              op_errors     [string];

  function automatic void error(string msg);
    n_errors++;
    if (n_errors <= 20) $display("ERROR: %s", msg);
  endfunction

  // ==========================================================================
  // Expected lane word
  // ==========================================================================
  function automatic bit is_active(lane_uop_t u, int unsigned k, logic [LANE_W-1:0] v0_word);
    int unsigned e;
    e = int'(u.elem0) + 4 * k;
    if (e < int'(u.vstart) || e >= int'(u.vl)) return 1'b0;
    return u.vm || u.mask_operand || v0_word[e/4];
  endfunction

  function automatic logic [63:0] slot(logic [LANE_W-1:0] word, int unsigned width,
                                       int unsigned index);
    return 64'((word >> (width * index)) & ((width == 64) ? '1 : ((64'd1 << width) - 1)));
  endfunction

  function automatic logic [LANE_W-1:0] put(logic [LANE_W-1:0] word, int unsigned width,
                                            int unsigned index, logic [63:0] value);
    logic [LANE_W-1:0] field;
    field = (width == 64) ? '1 : ((64'd1 << width) - 1);
    return (word & ~(field << (width * index))) | ((value & field) << (width * index));
  endfunction

  // Fills expect_word and expect_sat from the model. Widening and
  // narrowing micro-ops count active elements at 2*SEW.
  function automatic void predict(ref item_t it, input logic [LANE_W-1:0] old_word,
                                  input logic [LANE_W-1:0] v0_word);
    lane_uop_t u;
    int unsigned s, w, slots, half_base, narrow;
    elem_t r;
    logic [63:0] a, b, c;
    u = it.uop;
    s = width_of(u.sew);
    it.expect_word = old_word;
    it.expect_sat = 1'b0;
    if (u.d_w == OW_WIDE || u.a_w == OW_WIDE) begin
      w         = 2 * s;
      slots     = LANE_W / w;
      half_base = slots;
      for (int unsigned k = 0; k < slots; k++) begin
        if (!is_active(u, k, v0_word)) continue;
        if (u.d_w == OW_WIDE) begin
          narrow = u.a_part[0] * half_base + k;
          a = slot(it.a_word, s, narrow);
          narrow = u.b_part[0] * half_base + k;
          b = u.b_scalar ? u.scalar : slot(it.b_word, s, narrow);
          c = slot(old_word, w, k);
          it.expect_word = put(it.expect_word, w, k, compute_wide(u.op, u.sew, a, b, c));
        end else begin
          narrow = u.d_half * half_base + k;
          a = slot(it.a_word, w, k);
          b = u.b_scalar ? u.scalar : slot(it.b_word, s, narrow);
          r = compute(u.op, u.sew, a, b, 64'd0, u.vxrm);
          it.expect_word = put(it.expect_word, s, narrow, r.value);
          it.expect_sat = it.expect_sat | r.sat;
        end
      end
    end else begin
      slots = LANE_W / s;
      for (int unsigned k = 0; k < slots; k++) begin
        if (!is_active(u, k, v0_word)) continue;
        a = slot(it.a_word, s, k);
        b = u.b_scalar ? u.scalar : slot(it.b_word, s, k);
        c = slot(old_word, s, k);
        r = compute(u.op, u.sew, a, b, c, u.vxrm);
        it.expect_word = put(it.expect_word, s, k, r.value);
        it.expect_sat = it.expect_sat | r.sat;
      end
    end
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================
  // Per cycle: the operands of the next item are written through the vxl and
  // vlsu_ld ports, and the item whose operands were written in the previous
  // cycle is issued. Register sets rotate so no in-flight operand is
  // overwritten.
  int unsigned              next_set;
  int unsigned              next_dest;
  item_t                    staged;
  bit                       staged_valid;
  logic        [LANE_W-1:0] v0_shadow;

  task automatic idle_ports();
    vxl.wr_en      = 1'b0;
    save.wr_en     = 1'b0;
    vlsu_ld.wr_en  = 1'b0;
    vxl.rd_en      = 1'b0;
    vlsu_ld.rd_en  = 1'b0;
    vlsu_ix.rd_en  = 1'b0;
    vlsu_ix.wr_en  = 1'b0;
    vlsu_st.wr_en  = 1'b0;
    vxl.wr_be      = '1;
    vlsu_ld.wr_be  = '1;
    vlsu_ix.rd_reg = '0;
    vxl.rd_reg     = '0;
    vlsu_ld.rd_reg = '0;
  endtask

  // Issues the staged item, waiting while the lane is not ready
  task automatic issue_staged();
    bit ready_seen;
    if (!staged_valid) return;
    arith.valid = 1'b1;
    arith.uop   = staged.uop;
    ready_seen  = arith.ready;
    @(posedge clk);
    while (!ready_seen) begin
      @(negedge clk);
      ready_seen = arith.ready;
      @(posedge clk);
    end
    pending.push_back(staged);
    staged_valid = 1'b0;
    @(negedge clk);
    arith.valid = 1'b0;
  endtask

  // Writes v0 through the vxl port while nothing is staged
  task automatic write_v0(logic [LANE_W-1:0] value);
    issue_staged();
    vxl.wr_en   = 1'b1;
    vxl.wr_reg  = '0;
    vxl.wr_data = value;
    @(negedge clk);
    vxl.wr_en = 1'b0;
    v0_shadow = value;
    shadow[0] = value;
  endtask

  // Queues one item: operands written now, issue in the next cycle. Items
  // are predicted at issue from the shadow copy of the destination, which
  // the checker keeps current at write-back.
  task automatic send(lane_uop_t u, logic [LANE_W-1:0] a_word, logic [LANE_W-1:0] b_word);
    item_t it;
    int unsigned set;
    bit ready_seen;
    set       = next_set;
    next_set  = (next_set + 1) % N_SETS;
    u.a_reg   = VREG_W'(REG_A0 + set);
    u.b_reg   = VREG_W'(REG_B0 + set);
    u.d_reg   = VREG_W'(REG_D0 + next_dest);
    u.c_reg   = u.d_reg;
    u.id      = VID_W'(n_items);
    u.last    = 1'b1;
    next_dest = (next_dest + 1) % N_DEST;
    it.uop    = u;
    it.a_word = a_word;
    it.b_word = b_word;

    // Wait until no older item targets the same destination
    while (dest_busy(u.d_reg)) @(negedge clk);

    vxl.wr_en       = 1'b1;
    vxl.wr_reg      = u.a_reg;
    vxl.wr_data     = a_word;
    vlsu_ld.wr_en   = 1'b1;
    vlsu_ld.wr_reg  = u.b_reg;
    vlsu_ld.wr_data = b_word;
    if (staged_valid) begin
      arith.valid = 1'b1;
      arith.uop   = staged.uop;
    end

    // Ready is sampled before the edge, because a long operation drops it
    // at the very edge that takes it
    ready_seen = arith.ready;
    @(posedge clk);
    while (staged_valid && !ready_seen) begin
      @(negedge clk);
      vxl.wr_en     = 1'b0;
      vlsu_ld.wr_en = 1'b0;
      ready_seen    = arith.ready;
      @(posedge clk);
    end
    if (staged_valid) pending.push_back(staged);
    @(negedge clk);
    vxl.wr_en       = 1'b0;
    vlsu_ld.wr_en   = 1'b0;
    arith.valid     = 1'b0;
    shadow[u.a_reg] = a_word;
    shadow[u.b_reg] = b_word;
    predict(it, shadow[u.d_reg], v0_shadow);
    staged       = it;
    staged_valid = 1'b1;
    n_items++;
  endtask

  function automatic bit dest_busy(logic [VREG_W-1:0] d);
    foreach (pending[i]) if (pending[i].uop.d_reg == d) return 1'b1;
    if (reading && read_item.uop.d_reg == d) return 1'b1;
    if (checking && check_item.uop.d_reg == d) return 1'b1;
    if (staged_valid && staged.uop.d_reg == d) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drain();
    issue_staged();
    while (pending.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // ==========================================================================
  // Checker
  // ==========================================================================
  // Every write-back must come LATENCY cycles after its issue, in issue
  // order, with the item's id. A SEW 64 multiply takes two passes and writes
  // one cycle later, and no micro-op may be taken between its issue and its
  // write. The destination is read back through the vlsu_st port, whose
  // data the lane registers.
  longint unsigned issue_cycle[$];

  function automatic int unsigned latency_of(lane_uop_t u);
    bit multiply;
    multiply = u.op inside {LOP_MUL, LOP_MULH, LOP_MULHU, LOP_MULHSU, LOP_MACC, LOP_NMSAC,
                            LOP_MADD, LOP_NMSUB};
    return (multiply && u.sew == EW_64 && u.d_w != OW_WIDE) ? LATENCY + 1 : LATENCY;
  endfunction

  always @(posedge clk) begin
    if (rst_ni && arith.valid && arith.ready) issue_cycle.push_back(cycle);
  end

  // The destination of a write-back is addressed on the read port in the
  // next cycle, when the lane's write has landed. The lane reads it at the
  // end of that cycle and the data is checked at the edge after.
  always @(posedge clk) begin
    if (checking) begin
      if (vlsu_st.rd_data !== check_item.expect_word) begin
        op_errors[check_item.uop.op.name()]++;
        error($sformatf(
              "%s sew %s vxrm %0d a %h b %h scalar %h old %h: got %h, expected %h",
              check_item.uop.op.name(),
              check_item.uop.sew.name(),
              check_item.uop.vxrm,
              check_item.a_word,
              check_item.b_word,
              check_item.uop.scalar,
              shadow[check_item.uop.d_reg],
              vlsu_st.rd_data,
              check_item.expect_word
              ));
      end
      shadow[check_item.uop.d_reg] = vlsu_st.rd_data;
      checking                     = 1'b0;
    end
    if (reading) begin
      check_item    = read_item;
      checking      = 1'b1;
      reading       = 1'b0;
      vlsu_st.rd_en <= 1'b0;
    end
    if (rst_ni && arith.wb_valid) begin
      if (pending.size() == 0) begin
        error($sformatf("write-back id %0d with nothing in flight", arith.wb_id));
      end else begin
        item_t it;
        longint unsigned issued;
        int unsigned expected;
        it       = pending.pop_front();
        issued   = issue_cycle.pop_front();
        expected = latency_of(it.uop);
        if (cycle - issued != expected) begin
          error($sformatf(
                "%s sew %s d_w %s: write-back %0d cycles after issue, expected %0d",
                it.uop.op.name(),
                it.uop.sew.name(),
                it.uop.d_w.name(),
                cycle - issued,
                expected
                ));
        end
        if (expected != LATENCY && issue_cycle.size() != 0 && issue_cycle[0] < cycle) begin
          error($sformatf(
                "%s sew %s: micro-op taken %0d cycles after it, before its late write",
                it.uop.op.name(),
                it.uop.sew.name(),
                issue_cycle[0] - issued
                ));
        end
        if (arith.wb_id != it.uop.id || arith.wb_last != it.uop.last) begin
          error($sformatf(
                "write-back id %0d last %0b, expected %0d %0b",
                arith.wb_id,
                arith.wb_last,
                it.uop.id,
                it.uop.last
                ));
        end
        if (arith.vxsat !== it.expect_sat) begin
          op_errors[it.uop.op.name()]++;
          error($sformatf(
                "%s sew %s vxrm %0d a %h b %h scalar %h: vxsat %b, expected %b",
                it.uop.op.name(),
                it.uop.sew.name(),
                it.uop.vxrm,
                it.a_word,
                it.b_word,
                it.uop.scalar,
                arith.vxsat,
                it.expect_sat
                ));
        end
        if (it.expect_sat) n_sat_items++;
        read_item = it;
        reading   = 1'b1;
        vlsu_st.rd_en  <= 1'b1;
        vlsu_st.rd_reg <= it.uop.d_reg;
      end
    end
  end


  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  function automatic lane_uop_t base_uop(lop_e op, ew_e sew, logic [1:0] vxrm);
    lane_uop_t u;
    u       = '0;
    u.op    = op;
    u.sew   = sew;
    u.act_w = sew;
    u.a_w   = OW_SEW;
    u.d_w   = OW_SEW;
    u.vl    = VL_W'(VLEN);
    u.vm    = 1'b1;
    u.vxrm  = vxrm;
    return u;
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  // Operand words with corner values mixed in, so saturation, rounding and
  // sign boundaries come up often at every width
  function automatic logic [LANE_W-1:0] rand_word(int unsigned width);
    logic [LANE_W-1:0] word;
    logic [      63:0] corner[6];
    word      = rand64();
    corner[0] = '0;
    corner[1] = '1;
    corner[2] = 64'd1 << (width - 1);
    corner[3] = (64'd1 << (width - 1)) - 1;
    corner[4] = 64'd1;
    corner[5] = (64'd1 << (width - 1)) + 1;
    for (int unsigned k = 0; k < LANE_W / width; k++) begin
      if ($urandom_range(3) == 0) word = put(word, width, k, corner[$urandom_range(5)]);
    end
    return word;
  endfunction

  // Random masking, start, length and element base
  function automatic lane_uop_t rand_controls(lane_uop_t u, int unsigned slots);
    u.elem0 = VL_W'(4 * slots * $urandom_range(7));
    if ($urandom_range(3) == 0) begin
      u.vm = 1'b0;
    end
    if ($urandom_range(3) == 0) begin
      u.vstart = VL_W'(int'(u.elem0) + $urandom_range(4 * slots));
      u.vl     = VL_W'(int'(u.elem0) + $urandom_range(4 * slots));
    end else if ($urandom_range(3) == 0) begin
      u.vl = VL_W'(int'(u.elem0) + $urandom_range(4 * slots));
    end
    return u;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  localparam lop_e FXP_OPS[11] = '{
      LOP_SADDU,
      LOP_SADD,
      LOP_SSUBU,
      LOP_SSUB,
      LOP_AADDU,
      LOP_AADD,
      LOP_ASUBU,
      LOP_ASUB,
      LOP_SMUL,
      LOP_SSRL,
      LOP_SSRA
  };
  localparam lop_e SAT_OPS[5] = '{LOP_SADDU, LOP_SADD, LOP_SSUBU, LOP_SSUB, LOP_SMUL};
  localparam lop_e MAC_OPS[8] = '{
      LOP_MUL,
      LOP_MULH,
      LOP_MULHU,
      LOP_MULHSU,
      LOP_MACC,
      LOP_NMSAC,
      LOP_MADD,
      LOP_NMSUB
  };
  localparam lop_e WIDE_OPS[3] = '{LOP_MACC, LOP_WMACCSU, LOP_WMACCUS};
  localparam lop_e WIDE_CLIPS[2] = '{LOP_NCLIPU, LOP_NCLIP};
  localparam ew_e WIDTHS[4] = '{EW_8, EW_16, EW_32, EW_64};

  // Every operand pair at SEW 8: a word holds one value of a in all eight
  // slots, b words walk 0 to 255 eight at a time
  task automatic fxp_sew8_pairs();
    logic [LANE_W-1:0] a_word, b_word;
    foreach (FXP_OPS[o]) begin
      for (int mode = 0; mode < 4; mode++) begin
        for (int a = 0; a < 256; a++) begin
          a_word = {8{8'(a)}};
          for (int b = 0; b < 256; b += 8) begin
            for (int k = 0; k < 8; k++) b_word[8*k+:8] = 8'(b + k);
            send(base_uop(FXP_OPS[o], EW_8, 2'(mode)), a_word, b_word);
          end
        end
      end
      $display("tb: %s at SEW 8, every pair in four rounding modes", FXP_OPS[o].name());
    end
  endtask

  // vxsat per element: each pair again with only its own element active
  task automatic sat_sew8_elements();
    logic [LANE_W-1:0] a_word, b_word;
    lane_uop_t u;
    foreach (SAT_OPS[o]) begin
      for (int a = 0; a < 256; a++) begin
        a_word = {8{8'(a)}};
        for (int b = 0; b < 256; b += 8) begin
          for (int k = 0; k < 8; k++) b_word[8*k+:8] = 8'(b + k);
          for (int k = 0; k < 8; k++) begin
            u        = base_uop(SAT_OPS[o], EW_8, 2'(k % 4));
            u.vstart = VL_W'(4 * k);
            u.vl     = VL_W'(4 * k + 1);
            send(u, a_word, b_word);
          end
        end
      end
      $display("tb: %s at SEW 8, vxsat of every pair alone", SAT_OPS[o].name());
    end
  endtask

  // Clips at SEW 8: every 16-bit source with shifts 0 to 15, then shift
  // amounts with the unused upper bits set
  task automatic clip_sew8_all();
    logic [LANE_W-1:0] a_word, b_word;
    lane_uop_t u;
    foreach (WIDE_CLIPS[o]) begin
      for (int mode = 0; mode < 4; mode++) begin
        for (int shift = 0; shift < 16; shift++) begin
          b_word = {8{8'(shift | ($urandom_range(15) << 4))}};
          for (int a = 0; a < 65536; a += 4) begin
            for (int k = 0; k < 4; k++) a_word[16*k+:16] = 16'(a + k);
            u        = base_uop(WIDE_CLIPS[o], EW_8, 2'(mode));
            u.a_w    = OW_WIDE;
            u.act_w  = EW_16;
            u.d_half = 1'(a / 4);
            u.b_part = {2'b00, u.d_half};
            send(u, a_word, b_word);
          end
        end
      end
      $display("tb: %s at SEW 8, every source and shift in four rounding modes",
               WIDE_CLIPS[o].name());
    end
  endtask

  // Random fixed-point micro-ops at SEW 16, 32 and 64 with vector and scalar
  // operands, masks, start and length
  task automatic fxp_random(int unsigned count);
    lane_uop_t u;
    ew_e sew;
    int unsigned s;
    for (int unsigned n = 0; n < count; n++) begin
      sew = WIDTHS[1+$urandom_range(2)];
      s   = width_of(sew);
      if ($urandom_range(7) == 0) write_v0(rand64());
      if ($urandom_range(5) == 0 && sew != EW_64) begin
        u        = base_uop(WIDE_CLIPS[$urandom_range(1)], sew, 2'($urandom_range(3)));
        u.a_w    = OW_WIDE;
        u.act_w  = double_of(sew);
        u        = rand_controls(u, LANE_W / (2 * s));
        u.d_half = 1'($urandom_range(1));
        u.b_part = {2'b00, u.d_half};
        if ($urandom_range(1)) begin
          u.b_scalar = 1'b1;
          u.scalar   = rand64();
        end
        send(u, rand_word(2 * s), rand_word(s));
      end else begin
        u = base_uop(FXP_OPS[$urandom_range(10)], sew, 2'($urandom_range(3)));
        if (u.op == LOP_SMUL && sew == EW_64) u.op = LOP_SADD;
        u = rand_controls(u, LANE_W / s);
        if ($urandom_range(2) == 0) begin
          u.b_scalar = 1'b1;
          u.scalar   = rand64();
        end
        send(u, rand_word(s), rand_word(s));
      end
    end
    $display("tb: %0d random fixed-point micro-ops at SEW 16 to 64", count);
  endtask

  // Random multiply and multiply-add micro-ops at every SEW, and widening
  // multiply-add up to SEW 32. The high-half multiplies are not provided at
  // SEW 64.
  task automatic mac_random(int unsigned count);
    lane_uop_t u;
    ew_e sew;
    int unsigned s;
    for (int unsigned n = 0; n < count; n++) begin
      sew = WIDTHS[$urandom_range(3)];
      s   = width_of(sew);
      if ($urandom_range(7) == 0) write_v0(rand64());
      if ($urandom_range(3) == 0 && sew != EW_64) begin
        u        = base_uop(WIDE_OPS[$urandom_range(2)], sew, 2'd0);
        u.d_w    = OW_WIDE;
        u.act_w  = double_of(sew);
        u        = rand_controls(u, LANE_W / (2 * s));
        u.a_part = {2'b00, 1'($urandom_range(1))};
        u.b_part = u.a_part;
        if (u.op == LOP_WMACCUS || $urandom_range(2) == 0) begin
          u.b_scalar = 1'b1;
          u.scalar   = rand64();
        end
      end else begin
        u = base_uop(MAC_OPS[$urandom_range(7)], sew, 2'd0);
        if (sew == EW_64 && (u.op == LOP_MULH || u.op == LOP_MULHU || u.op == LOP_MULHSU)) begin
          u.op = LOP_MUL;
        end
        u = rand_controls(u, LANE_W / s);
        if ($urandom_range(2) == 0) begin
          u.b_scalar = 1'b1;
          u.scalar   = rand64();
        end
      end
      send(u, rand_word(s), rand_word(s));
      if (one_at_a_time) drain();
    end
    $display("tb: %0d random multiply and multiply-add micro-ops", count);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  longint unsigned max_cycles;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 40_000_000;
    wait (cycle >= max_cycles);
    $fatal(1, "watchdog: %0d cycles", max_cycles);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "vlane_fxp_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    // +one_at_a_time lets every micro-op finish before the next is sent
    one_at_a_time = $test$plusargs("one_at_a_time");
    cycle         = 0;
    n_items       = 0;
    n_errors      = 0;
    n_sat_items   = 0;
    next_set      = 0;
    next_dest     = 0;
    staged_valid  = 1'b0;
    reading       = 1'b0;
    checking      = 1'b0;
    arith.valid   = 1'b0;
    arith.uop     = '0;
    idle_ports();
    vlsu_st.rd_en  <= 1'b0;
    vlsu_st.rd_reg <= '0;
    rst_ni = 1'b0;
    repeat (8) @(posedge clk);
    rst_ni = 1'b1;
    @(negedge clk);

    // Known contents in every register, v0 all ones
    for (int r = 0; r < N_VREGS; r++) begin
      shadow[r]   = (r == 0) ? '1 : rand64();
      vxl.wr_en   = 1'b1;
      vxl.wr_reg  = VREG_W'(r);
      vxl.wr_data = shadow[r];
      @(negedge clk);
    end
    vxl.wr_en = 1'b0;
    v0_shadow = shadow[0];
    @(negedge clk);
    if (v0 !== v0_shadow) error($sformatf("v0_o %h, expected %h", v0, v0_shadow));

    $display("tb: test %s, seed %0d", test_name, seed);
    case (test_name)
      "vlane_fxp_sew8": begin
        fxp_sew8_pairs();
        sat_sew8_elements();
      end
      "vlane_clip_sew8": clip_sew8_all();
      "vlane_fxp_random": fxp_random(200_000);
      "vlane_mac_random": mac_random(200_000);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    drain();
    if (v0 !== v0_shadow) error($sformatf("v0_o %h, expected %h", v0, v0_shadow));

    foreach (op_errors[name]) $display("tb: %s: %0d errors", name, op_errors[name]);
    $display("tb: %0d micro-ops, %0d with vxsat expected, %0d errors, %0d cycles", n_items,
             n_sat_items, n_errors, cycle);
    if (n_items == 0) error("no micro-op checked");
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors", n_errors);
    end
  end

endmodule
