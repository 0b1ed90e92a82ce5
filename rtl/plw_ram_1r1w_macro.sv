// Register file macro of one shape

module plw_ram_1r1w_macro
  import plw_ram_pkg::*;
#(
  parameter int unsigned SHAPE = 0,
  localparam int unsigned DEPTH = REGFILE_DEPTH[SHAPE],
  localparam int unsigned WIDTH = REGFILE_WIDTH[SHAPE],
  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
  input  logic                  clk_i,
  input  logic                  write_enable_i,
  input  logic [ADDR_WIDTH-1:0] write_addr_i,
  input  logic [     WIDTH-1:0] write_data_i,
  input  logic                  read_enable_i,
  input  logic [ADDR_WIDTH-1:0] read_addr_i,
  output logic [     WIDTH-1:0] read_data_o
);

  // Write every bit, the macro mask is not used
  localparam logic [WIDTH-1:0] WRITE_MASK = '1;

  if (SHAPE == 0) begin : gen_32x46
    fakeregfile_32x46 u_macro (
      .rdata_out(read_data_o),
      .raddr_in (read_addr_i),
      .ren_in   (read_enable_i),
      .wdata_in (write_data_i),
      .waddr_in (write_addr_i),
      .wen_in   (write_enable_i),
      .wmask_in (WRITE_MASK),
      .rclk     (clk_i),
      .wclk     (clk_i)
    );
  end else if (SHAPE == 1) begin : gen_64x64
    fakeregfile_64x64 u_macro (
      .rdata_out(read_data_o),
      .raddr_in (read_addr_i),
      .ren_in   (read_enable_i),
      .wdata_in (write_data_i),
      .waddr_in (write_addr_i),
      .wen_in   (write_enable_i),
      .wmask_in (WRITE_MASK),
      .rclk     (clk_i),
      .wclk     (clk_i)
    );
  end else begin : gen_128x64
    fakeregfile_128x64 u_macro (
      .rdata_out(read_data_o),
      .raddr_in (read_addr_i),
      .ren_in   (read_enable_i),
      .wdata_in (write_data_i),
      .waddr_in (write_addr_i),
      .wen_in   (write_enable_i),
      .wmask_in (WRITE_MASK),
      .rclk     (clk_i),
      .wclk     (clk_i)
    );
  end

endmodule
