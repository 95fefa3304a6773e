(* blackbox *)
module fakeram7_256x256 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [255:0] wd_in,
    output [255:0] rd_out
);
endmodule

(* blackbox *)
module fakeram7_64x256 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [255:0] wd_in,
    output [255:0] rd_out
);
endmodule

(* blackbox *)
module fakeram_256x128 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [127:0] wd_in,
    output [127:0] rd_out
);
endmodule

(* blackbox *)
module fakeram_256x64 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [63:0] wd_in,
    output [63:0] rd_out
);
endmodule

(* blackbox *)
module fakeram7_256x34 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [33:0] wd_in,
    output [33:0] rd_out
);
endmodule

(* blackbox *)
module fakeram7_256x32 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [31:0] wd_in,
    output [31:0] rd_out
);
endmodule

(* blackbox *)
module fakeram7_128x64 (
    input clk,
    input ce_in,
    input we_in,
    input [6:0] addr_in,
    input [63:0] wd_in,
    output [63:0] rd_out
);
endmodule

(* blackbox *)
module fakeram7_2048x39 (
    input clk,
    input ce_in,
    input we_in,
    input [10:0] addr_in,
    input [38:0] wd_in,
    output [38:0] rd_out
);
endmodule

(* blackbox *)
module fakeram_512x8 (
    input clk,
    input ce_in,
    input we_in,
    input [8:0] addr_in,
    input [7:0] wd_in,
    output [7:0] rd_out
);
endmodule

(* blackbox *)
module fakeram7_64x28 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [27:0] wd_in,
    output [27:0] rd_out
);
endmodule

(* blackbox *)
module fakeram_32x46 (
    input clk,
    input ce_in,
    input we_in,
    input [4:0] addr_in,
    input [45:0] wd_in,
    output [45:0] rd_out
);
endmodule

(* blackbox *)
module fakeregfile_128x64 (
    input rclk,
    input wclk,
    input ren_in,
    input [6:0] raddr_in,
    output [63:0] rdata_out,
    input wen_in,
    input [6:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in
);
endmodule

(* blackbox *)
module fakeregfile_64x64 (
    input rclk,
    input wclk,
    input ren_in,
    input [5:0] raddr_in,
    output [63:0] rdata_out,
    input wen_in,
    input [5:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in
);
endmodule

(* blackbox *)
module fakeregfile_32x46 (
    input rclk,
    input wclk,
    input ren_in,
    input [4:0] raddr_in,
    output [45:0] rdata_out,
    input wen_in,
    input [4:0] waddr_in,
    input [45:0] wdata_in,
    input [45:0] wmask_in
);
endmodule
