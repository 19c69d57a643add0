// ============================================================================
// gls_macros.v : ASAP7 flip-flop and RAM macro models for gate-level simulation
// ============================================================================

// Same function as the platform model, whose state sits in a primitive that
// a testbench cannot set. Q is a variable so the reset check can load random
// states and put every flip-flop back to unknown.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

// One port without a write mask. Contents and the read word start unknown,
// and an unknown enable or write enable makes them unknown again.

module gls_fakeram #(
    parameter WORDS = 256,
    parameter WIDTH = 256,
    parameter AW    = 8
) (
    output reg [WIDTH-1:0] rd_out,
    input      [   AW-1:0] addr_in,
    input                  we_in,
    input      [WIDTH-1:0] wd_in,
    input                  clk,
    input                  ce_in
);

  reg [WIDTH-1:0] mem[0:WORDS-1];
  integer word;

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0) begin
      rd_out <= {WIDTH{1'bx}};
      for (word = 0; word < WORDS; word = word + 1) begin
        mem[word] <= {WIDTH{1'bx}};
      end
    end
  end

endmodule

module fakeram7_256x256 (
    output [255:0] rd_out,
    input  [  7:0] addr_in,
    input          we_in,
    input  [255:0] wd_in,
    input          clk,
    input          ce_in
);
  gls_fakeram #(
      .WORDS(256),
      .WIDTH(256),
      .AW   (8)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_64x256 (
    output [255:0] rd_out,
    input  [  5:0] addr_in,
    input          we_in,
    input  [255:0] wd_in,
    input          clk,
    input          ce_in
);
  gls_fakeram #(
      .WORDS(64),
      .WIDTH(256),
      .AW   (6)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_128x64 (
    output [63:0] rd_out,
    input  [ 6:0] addr_in,
    input         we_in,
    input  [63:0] wd_in,
    input         clk,
    input         ce_in
);
  gls_fakeram #(
      .WORDS(128),
      .WIDTH(64),
      .AW   (7)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

// One read and one write port, every bit written. Contents and the read word
// start unknown, and an unknown enable makes the written word or the read
// word unknown.
module fakeregfile_64x64 (
    output reg [63:0] rdata_out,
    input      [ 5:0] raddr_in,
    input             ren_in,
    input             rclk,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    input             wen_in,
    input             wclk
);

  reg [63:0] mem[0:63];
  integer word;
  integer bit_index;

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
        if (wmask_in[bit_index] !== 1'b0) begin
          mem[waddr_in][bit_index] <= wmask_in[bit_index] ? wdata_in[bit_index] : 1'bx;
        end
      end
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < 64; word = word + 1) begin
        mem[word] <= {64{1'bx}};
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
