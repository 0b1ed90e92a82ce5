// Model of the fakeregfile_64x64 macro

module fakeregfile_64x64 (
  output logic [63:0] rdata_out,
  input  logic [ 5:0] raddr_in,
  input  logic        ren_in,
  input  logic [63:0] wdata_in,
  input  logic [ 5:0] waddr_in,
  input  logic        wen_in,
  input  logic [63:0] wmask_in,
  input  logic        rclk,
  input  logic        wclk
);

  plw_macro_1r1w_model #(
    .NAME ("fakeregfile_64x64"),
    .DEPTH(64),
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
