(* blackbox *)
module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);
endmodule

(* blackbox *)
module fakeram7_64x256 (
    output [255:0] rd_out,
    input  [  5:0] addr_in,
    input          we_in,
    input  [255:0] wd_in,
    input          clk,
    input          ce_in
);
endmodule

(* blackbox *)
module fakeram7_256x256 (
    output [255:0] rd_out,
    input  [  7:0] addr_in,
    input          we_in,
    input  [255:0] wd_in,
    input          clk,
    input          ce_in
);
endmodule

(* blackbox *)
module fakeram7_2048x39 (
    output [38:0] rd_out,
    input  [10:0] addr_in,
    input         we_in,
    input  [38:0] wd_in,
    input         clk,
    input         ce_in
);
endmodule

(* blackbox *)
module fakeram7_128x64 (
    output [63:0] rd_out,
    input  [ 6:0] addr_in,
    input         we_in,
    input  [63:0] wd_in,
    input         clk,
    input         ce_in
);
endmodule

(* blackbox *)
module fakeram7_256x32 (
    output [31:0] rd_out,
    input  [ 7:0] addr_in,
    input         we_in,
    input  [31:0] wd_in,
    input         clk,
    input         ce_in
);
endmodule

(* blackbox *)
module fakeregfile_32x46 (
    input         rclk,
    input         wclk,
    output [45:0] rdata_out,
    input         wen_in,
    input         ren_in,
    input  [ 4:0] raddr_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in
);
endmodule

(* blackbox *)
module fakeregfile_64x64 (
    input         rclk,
    input         wclk,
    output [63:0] rdata_out,
    input         wen_in,
    input         ren_in,
    input  [ 5:0] raddr_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
endmodule

(* blackbox *)
module fakeregfile_128x64 (
    input         rclk,
    input         wclk,
    output [63:0] rdata_out,
    input         wen_in,
    input         ren_in,
    input  [ 6:0] raddr_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);
endmodule
