// Black-box views of the ASAP7 register-file macros for elaboration and synthesis
(* blackbox *)
module fakeregfile_128x64 (
    input  [6:0]  raddr_in,
    input         ren_in,
    input         rclk,
    output [63:0] rdata_out,
    input  [6:0]  waddr_in,
    input         wen_in,
    input         wclk,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
endmodule

(* blackbox *)
module fakeregfile_64x64 (
    input  [5:0]  raddr_in,
    input         ren_in,
    input         rclk,
    output [63:0] rdata_out,
    input  [5:0]  waddr_in,
    input         wen_in,
    input         wclk,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
endmodule
