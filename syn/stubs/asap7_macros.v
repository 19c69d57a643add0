// ============================================================================
// asap7_macros.v : Black-box stubs for ASAP7 macros and cells
// ============================================================================

(* blackbox *)
module fakeram7_256x256 (
    output [255:0] rd_out,
    input  [7:0]   addr_in,
    input          we_in,
    input  [255:0] wd_in,
    input          clk,
    input          ce_in
);
endmodule

(* blackbox *)
module fakeram7_64x256 (
    output [255:0] rd_out,
    input  [5:0]   addr_in,
    input          we_in,
    input  [255:0] wd_in,
    input          clk,
    input          ce_in
);
endmodule

(* blackbox *)
module fakeram7_128x64 (
    output [63:0] rd_out,
    input  [6:0]  addr_in,
    input         we_in,
    input  [63:0] wd_in,
    input         clk,
    input         ce_in
);
endmodule

(* blackbox *)
module fakeregfile_64x64 (
    output [63:0] rdata_out,
    input  [5:0]  raddr_in,
    input         ren_in,
    input         rclk,
    input  [5:0]  waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         wen_in,
    input         wclk
);
endmodule

(* blackbox *)
module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);
endmodule
