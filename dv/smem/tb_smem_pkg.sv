// ============================================================================
// tb_smem_pkg.sv : Reference model of one shared-memory bank
// ============================================================================

package tb_smem_pkg;

  import jv_pkg::*;

  localparam int unsigned ROWS = BANK_ROWS;
  localparam int unsigned BYTES = WORD_BYTES;

  // Expected response of one request
  typedef struct {
    dest_t            dst;
    logic [TAG_W-1:0] tag;
    status_e          status;
    int               beats;
    logic [127:0]     data[4];
    logic [15:0]      cmp[4];
    int               stream;
    int               seq;
    int               row;
    bit               modifies;
    op_e              op;
  } expect_t;

  // ==========================================================================
  // Bank model
  // ==========================================================================
  // Requests are applied one at a time in arrival order. Bytes whose value
  // is not known (RAM after power-up, rows hit by a request lost in a reset)
  // are not compared.
  class smem_model;

    logic [7:0] mem[ROWS][BYTES];
    bit         known[ROWS][BYTES];
    bit         resv_valid[MAX_NODES];
    int         resv_row[MAX_NODES];
    bit         owned;
    int         owner;

    function new();
      foreach (known[r, b]) known[r][b] = 1'b0;
      clear_resv();
      owned = 1'b1;
      owner = 0;
    endfunction

    function void clear_resv();
      foreach (resv_valid[t]) resv_valid[t] = 1'b0;
    endfunction

    function void forget_row(int row);
      for (int b = 0; b < BYTES; b++) known[row][b] = 1'b0;
    endfunction

    function void set_cfg(bit new_owned, int new_owner);
      if (new_owned != owned || new_owner != owner) clear_resv();
      owned = new_owned;
      owner = new_owner;
    endfunction

    function void clear_row_resv(int row);
      foreach (resv_valid[t]) if (resv_row[t] == row) resv_valid[t] = 1'b0;
    endfunction

    // Byte range of a naturally aligned access
    static function int size_bytes(size_e size);
      return 1 << int'(size);
    endfunction

    static function bit amo_op(op_e op);
      return op >= OP_AMOSWAP && op <= OP_AMOMAXU;
    endfunction

    // RV64A arithmetic on sign-extended values
    static function logic [63:0] amo_calc(op_e op, bit word, logic [63:0] old_value,
                                          logic [63:0] operand);
      longint          a;
      longint          b;
      longint unsigned ua;
      longint unsigned ub;
      logic   [63:0]   r;
      if (word) begin
        a  = longint'($signed(old_value[31:0]));
        b  = longint'($signed(operand[31:0]));
        ua = longint'(old_value[31:0]);
        ub = longint'(operand[31:0]);
      end else begin
        a  = $signed(old_value);
        b  = $signed(operand);
        ua = old_value;
        ub = operand;
      end
      case (op)
        OP_AMOSWAP: r = b;
        OP_AMOADD:  r = a + b;
        OP_AMOXOR:  r = a ^ b;
        OP_AMOAND:  r = a & b;
        OP_AMOOR:   r = a | b;
        OP_AMOMIN:  r = (a < b) ? a : b;
        OP_AMOMAX:  r = (a > b) ? a : b;
        OP_AMOMINU: r = (ua < ub) ? ua : ub;
        OP_AMOMAXU: r = (ua > ub) ? ua : ub;
        default:    r = 'x;
      endcase
      return r;
    endfunction

    // Apply one request and return its expected response
    function expect_t access (op_e op, size_e size, int row, int offset, dest_t src,
                              logic [TAG_W-1:0] tag, int part, logic [511:0] wdata,
                              logic [63:0] wmask);
      expect_t e;
      int      nbytes;
      int      base;
      int      chunk;
      bit      ok;
      bit      valid_size;

      e.dst      = src;
      e.tag      = tag;
      e.status   = ST_OK;
      e.beats    = 1;
      e.row      = row;
      e.op       = op;
      e.modifies = 1'b0;
      for (int k = 0; k < 4; k++) begin
        e.data[k] = '0;
        e.cmp[k]  = '0;
      end

      nbytes = size_bytes(size);
      base   = offset & ~(nbytes - 1);
      chunk  = offset / 16;

      if (op == OP_READ || op == OP_WRITE) valid_size = (size <= SZ_64);
      else valid_size = (size == SZ_4 || size == SZ_8);
      ok = (op <= OP_AMOMAXU) && valid_size && owned && (part == owner);

      if (!ok) begin
        e.status = ST_ERR;
        return e;
      end

      case (op)
        OP_READ, OP_LR: begin
          if (op == OP_READ && size > SZ_16) begin
            e.beats = 4;
            for (int b = 0; b < BYTES; b++) begin
              e.data[b/16][(b%16)*8+:8] = mem[row][b];
              e.cmp[b/16][b%16]         = known[row][b];
            end
          end else begin
            for (int b = base; b < base + nbytes; b++) begin
              e.data[0][(b%16)*8+:8] = mem[row][b];
              e.cmp[0][b%16]         = known[row][b];
            end
          end
          if (op == OP_LR) begin
            resv_valid[src.node] = 1'b1;
            resv_row[src.node]   = row;
          end
        end

        OP_WRITE: begin
          e.modifies = 1'b1;
          for (int b = 0; b < BYTES; b++) begin
            if (wmask[b]) begin
              mem[row][b]   = wdata[b*8+:8];
              known[row][b] = 1'b1;
            end
          end
          clear_row_resv(row);
        end

        OP_SC: begin
          bit pass;
          pass = resv_valid[src.node] && resv_row[src.node] == row;
          resv_valid[src.node] = 1'b0;
          if (pass) begin
            e.modifies = 1'b1;
            for (int b = base; b < base + nbytes; b++) begin
              mem[row][b]   = wdata[b*8+:8];
              known[row][b] = 1'b1;
            end
            clear_row_resv(row);
          end
          // 0 on success, 1 on failure, in the access's own lanes
          e.data[0][(base%16)*8+:8] = pass ? 8'd0 : 8'd1;
          for (int b = base; b < base + nbytes; b++) e.cmp[0][b%16] = 1'b1;
        end

        default: begin
          logic [63:0] old_value;
          logic [63:0] operand;
          logic [63:0] result;
          bit          all_known;
          e.modifies = 1'b1;
          old_value  = '0;
          operand    = '0;
          all_known  = 1'b1;
          for (int i = 0; i < nbytes; i++) begin
            old_value[i*8+:8] = mem[row][base+i];
            operand[i*8+:8]   = wdata[(base+i)*8+:8];
            all_known &= known[row][base+i];
            e.data[0][((base+i)%16)*8+:8] = mem[row][base+i];
            e.cmp[0][(base+i)%16]         = known[row][base+i];
          end
          result = amo_calc(op, size == SZ_4, old_value, operand);
          for (int i = 0; i < nbytes; i++) begin
            mem[row][base+i]   = result[i*8+:8];
            known[row][base+i] = all_known || op == OP_AMOSWAP;
          end
          clear_row_resv(row);
        end
      endcase
      return e;
    endfunction

  endclass

endpackage
