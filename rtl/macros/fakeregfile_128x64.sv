// Model of the fakeregfile_128x64 macro

module fakeregfile_128x64 (
  output logic [63:0] rdata_out,
  input  logic [ 6:0] raddr_in,
  input  logic        ren_in,
  input  logic [63:0] wdata_in,
  input  logic [ 6:0] waddr_in,
  input  logic        wen_in,
  input  logic [63:0] wmask_in,
  input  logic        rclk,
  input  logic        wclk
);

  plw_macro_1r1w_model #(
    .NAME ("fakeregfile_128x64"),
    .DEPTH(128),
    .WIDTH(64)
  ) u_model (
    .rclk     (rclk),
    .wclk     (wclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in),
    .rdata_out(rdata_out)
  );

endmodule
