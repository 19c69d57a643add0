// ============================================================================
// jv_core_trace.sv : Retirement trace in the Spike commit-log format
// ============================================================================

module jv_core_trace
  import jv_core_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] hart_id_i,
    input logic        w_retire,
    input logic [63:0] w_pc_q,
    input logic [31:0] w_instr_q,
    input ctrl_t       w_ctrl_q,
    input logic [1:0]  priv,
    input logic        rf_we,
    input logic [4:0]  rf_waddr,
    input logic [63:0] rf_wdata,
    input logic [63:0] w_addr_q,
    input logic [63:0] w_store_q,
    input logic        csr_write,
    input logic [63:0] csr_rdata,
    input logic [63:0] mstatus,
    input logic [7:0][7:0] pmp_cfg,
    input logic        w_vfault,
    input logic        w_vtype_write_q,
    input logic [63:0] vl,
    input logic [63:0] vtype,
    input logic [63:0] vstart
);

  int    fd;
  bit    enabled;
  bit    opened;
  string dir;
  string pending;
  logic  pending_valid;
  logic  pending_csr;
  logic  pending_mret;
  logic  pending_vset;
  logic  pending_vec;
  logic  pending_dirty;
  logic  pending_vcsr;
  logic  pending_vtype;
  logic  pending_keep_vl;
  string pending_x;

  initial begin
    fd      = 0;
    opened  = 1'b0;
    enabled = $value$plusargs("trace_dir=%s", dir);
  end

  function automatic string csr_name(logic [11:0] addr);
    case (addr)
      12'h008: return "vstart";
      12'h009: return "vxsat";
      12'h00A: return "vxrm";
      12'h00F: return "vcsr";
      12'h300: return "mstatus";
      12'h301: return "misa";
      12'h304: return "mie";
      12'h305: return "mtvec";
      12'h306: return "mcounteren";
      12'h340: return "mscratch";
      12'h341: return "mepc";
      12'h342: return "mcause";
      12'h343: return "mtval";
      12'h344: return "mip";
      12'h7C0: return "mbuserraddr";
      12'h7C1: return "mbuserrcause";
      12'hB00: return "mcycle";
      12'hB02: return "minstret";
      default: begin
        if (addr[11:4] == 8'h3A) return $sformatf("pmpcfg%0d", addr[3:0]);
        if (addr[11:6] == 6'b0011_10 || addr[11:6] == 6'b0011_11)
          return $sformatf("pmpaddr%0d", addr[5:0] - 6'h30);
        return $sformatf("csr%0d", addr);
      end
    endcase
  endfunction

  function automatic string store_value(logic [1:0] size, logic [63:0] value);
    case (size)
      2'd0:    return $sformatf("0x%02h", value[7:0]);
      2'd1:    return $sformatf("0x%04h", value[15:0]);
      2'd2:    return $sformatf("0x%08h", value[31:0]);
      default: return $sformatf("0x%016h", value);
    endcase
  endfunction

  // Vector state as the reference model prints it ahead of register writes
  function automatic string vector_prefix(logic [63:0] type_value, logic [63:0] length);
    string group;
    if (type_value[2]) begin
      group = $sformatf("mf%0d", 1 << (4 - int'(type_value[1:0])));
    end else begin
      group = $sformatf("m%0d", 1 << int'(type_value[1:0]));
    end
    return $sformatf(" e%0d %s l%0d", 8 << int'(type_value[5:3]), group, length);
  endfunction

  function automatic logic vector_csr_write(logic [11:0] addr);
    return (addr == 12'h008) || (addr == 12'h009) || (addr == 12'h00A) || (addr == 12'h00F);
  endfunction

  // Monitor state, updated in order within the clock event
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i) begin
    if (enabled && rst_ni) begin
      if (!opened) begin
        fd     = $fopen($sformatf("%s/rtl_hart%0d.log", dir, hart_id_i), "w");
        opened = 1'b1;
        if (fd == 0) begin
          $fatal(1, "jv_core_trace: cannot open %s", dir);
        end
      end

      // CSR values print a cycle late, after the write has landed
      if (pending_valid) begin
        if (pending_vset) begin
          pending = {pending, pending_x, $sformatf(" c8_vstart 0x%016h", vstart)};
          if (pending_dirty) pending = {pending, $sformatf(" c768_mstatus 0x%016h", mstatus)};
          if (!pending_keep_vl || vtype[63]) begin
            pending = {pending, $sformatf(" c3104_vl 0x%016h", vl)};
          end
          if (pending_vtype) pending = {pending, $sformatf(" c3105_vtype 0x%016h", vtype)};
        end else if (pending_vec) begin
          pending = {pending, vector_prefix(vtype, vl), $sformatf(" c8_vstart 0x%016h", vstart)};
          if (pending_dirty) pending = {pending, $sformatf(" c768_mstatus 0x%016h", mstatus)};
          pending = {pending, pending_x};
        end else begin
          pending = {pending, pending_x};
        end
        if (pending_vcsr) begin
          pending = {pending, $sformatf(" c9_vxsat 0x%016h c10_vxrm 0x%016h", {63'd0, csr_rdata[0]},
                                        {62'd0, csr_rdata[2:1]})};
        end else if (pending_csr) begin
          pending = {pending, $sformatf(" c%0d_%s 0x%016h", w_instr_q[31:20],
                                        csr_name(w_instr_q[31:20]), csr_rdata)};
        end
        if (pending_csr && pending_dirty) begin
          pending = {pending, $sformatf(" c768_mstatus 0x%016h", mstatus)};
        end
        if (pending_mret) begin
          pending = {pending, $sformatf(" c768_mstatus 0x%016h c1957_tcontrol 0x%016h",
                                        mstatus, 64'd0)};
        end
        $fwrite(fd, "%s\n", pending);
        pending_valid = 1'b0;
      end

      if (w_retire || w_vfault) begin
        string line;
        line      = $sformatf("core %3d: %0d 0x%016h (0x%08h)", hart_id_i, priv, w_pc_q, w_instr_q);
        pending_x = "";
        if (rf_we && rf_waddr != 5'd0) begin
          pending_x = (rf_waddr < 5'd10) ? $sformatf(" x%0d  0x%016h", rf_waddr, rf_wdata)
                                         : $sformatf(" x%0d 0x%016h", rf_waddr, rf_wdata);
        end
        if (!w_ctrl_q.vset && !w_ctrl_q.vec) begin
          line      = {line, pending_x};
          pending_x = "";
        end
        case (w_ctrl_q.mem)
          MEM_LOAD, MEM_LR: line = {line, $sformatf(" mem 0x%016h", w_addr_q)};
          MEM_STORE: line = {line, $sformatf(" mem 0x%016h ", w_addr_q),
                             store_value(w_ctrl_q.mem_size, w_store_q)};
          MEM_AMO: line = {line, $sformatf(" mem 0x%016h mem 0x%016h ", w_addr_q, w_addr_q),
                           store_value(w_ctrl_q.mem_size, jv_core_trace_amo(w_ctrl_q, rf_wdata,
                                                                             w_store_q))};
          MEM_SC: begin
            if (rf_wdata == 64'd0) begin
              line = {line, $sformatf(" mem 0x%016h ", w_addr_q),
                      store_value(w_ctrl_q.mem_size, w_store_q)};
            end
          end
          default: ;
        endcase
        pending       = line;
        pending_valid = 1'b1;
        pending_csr   = w_retire && w_ctrl_q.csr && csr_write &&
                        !pmpaddr_locked(w_instr_q[31:20]);
        pending_mret  = w_retire && w_ctrl_q.mret;
        pending_vset  = w_retire && w_ctrl_q.vset;
        pending_vtype = w_vtype_write_q;
        // vsetvl and vsetvli with rd and rs1 both x0 log vl only when it sets vill
        pending_keep_vl = !(w_instr_q[31] && w_instr_q[30]) && (w_instr_q[19:15] == 5'd0) &&
                          (w_instr_q[11:7] == 5'd0);
        pending_vec   = w_ctrl_q.vec;
        pending_vcsr  = pending_csr && (w_instr_q[31:20] == 12'h00F);
        pending_dirty = (mstatus[10:9] != 2'b11) &&
                        (w_ctrl_q.vset || w_ctrl_q.vec ||
                         (pending_csr && vector_csr_write(w_instr_q[31:20])));
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Spike logs no write to a locked PMP address register
  function automatic logic pmpaddr_locked(logic [11:0] addr);
    int index;
    if (addr < 12'h3B0 || addr > 12'h3B7) return 1'b0;
    index = int'(addr[2:0]);
    if (pmp_cfg[index][7]) return 1'b1;
    if (index < 7 && pmp_cfg[index + 1][7] && pmp_cfg[index + 1][4:3] == 2'd1) return 1'b1;
    return 1'b0;
  endfunction

  // Value an AMO stores, from the old value and the operand
  function automatic logic [63:0] jv_core_trace_amo(ctrl_t ctrl, logic [63:0] old_value,
                                                    logic [63:0] operand);
    logic [63:0] a;
    logic [63:0] b;
    logic        word;
    word = (ctrl.mem_size == 2'd2);
    a    = word ? {{32{old_value[31]}}, old_value[31:0]} : old_value;
    b    = word ? {{32{operand[31]}}, operand[31:0]} : operand;
    case (ctrl.amo_op)
      jv_pkg::OP_AMOSWAP: return b;
      jv_pkg::OP_AMOADD:  return a + b;
      jv_pkg::OP_AMOXOR:  return a ^ b;
      jv_pkg::OP_AMOAND:  return a & b;
      jv_pkg::OP_AMOOR:   return a | b;
      jv_pkg::OP_AMOMIN:  return ($signed(a) < $signed(b)) ? a : b;
      jv_pkg::OP_AMOMAX:  return ($signed(a) < $signed(b)) ? b : a;
      jv_pkg::OP_AMOMINU: return word ? ((a[31:0] < b[31:0]) ? a : b) : ((a < b) ? a : b);
      default:            return word ? ((a[31:0] < b[31:0]) ? b : a) : ((a < b) ? b : a);
    endcase
  endfunction

  final begin
    if (opened && fd != 0) begin
      if (pending_valid) begin
        $fwrite(fd, "%s\n", pending);
      end
      $fclose(fd);
    end
  end

endmodule

bind jv_core jv_core_trace u_core_trace (.*);
