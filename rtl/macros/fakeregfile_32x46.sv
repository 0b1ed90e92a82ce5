// Model of the fakeregfile_32x46 macro

module fakeregfile_32x46 (
  output logic [45:0] rdata_out,
  input  logic [ 4:0] raddr_in,
  input  logic        ren_in,
  input  logic [45:0] wdata_in,
  input  logic [ 4:0] waddr_in,
  input  logic        wen_in,
  input  logic [45:0] wmask_in,
  input  logic        rclk,
  input  logic        wclk
);

  plw_macro_1r1w_model #(
    .NAME ("fakeregfile_32x46"),
    .DEPTH(32),
    .WIDTH(46)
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
