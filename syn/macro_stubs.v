// ASAP7 macro and cell port stubs for lint and elaboration

(* blackbox *)
module fakeregfile_32x46 (
  output [45:0] rdata_out,
  input [4:0] raddr_in,
  input ren_in,
  input [45:0] wdata_in,
  input [4:0] waddr_in,
  input wen_in,
  input [45:0] wmask_in,
  input rclk,
  input wclk
);
endmodule

(* blackbox *)
module fakeregfile_128x64 (
  output [63:0] rdata_out,
  input [6:0] raddr_in,
  input ren_in,
  input [63:0] wdata_in,
  input [6:0] waddr_in,
  input wen_in,
  input [63:0] wmask_in,
  input rclk,
  input wclk
);
endmodule

(* blackbox *)
module fakeregfile_64x64 (
  output [63:0] rdata_out,
  input [5:0] raddr_in,
  input ren_in,
  input [63:0] wdata_in,
  input [5:0] waddr_in,
  input wen_in,
  input [63:0] wmask_in,
  input rclk,
  input wclk
);
endmodule

(* blackbox *)
module ICGx1_ASAP7_75t_R (
  output GCLK,
  input ENA,
  input SE,
  input CLK
);
endmodule
