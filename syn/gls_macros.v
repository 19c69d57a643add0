// ============================================================================
// gls_macros.v : ASAP7 flip-flop and fakeram models for gate-level simulation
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
