// One-port RAM macro of one shape

module plw_ram_1p_macro
  import plw_ram_pkg::*;
#(
  parameter int unsigned SHAPE = 0,
  localparam int unsigned DEPTH = RAM_DEPTH[SHAPE],
  localparam int unsigned WIDTH = RAM_WIDTH[SHAPE],
  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
  input  logic                  clk_i,
  input  logic                  enable_i,
  input  logic                  write_enable_i,
  input  logic [ADDR_WIDTH-1:0] addr_i,
  input  logic [     WIDTH-1:0] write_data_i,
  output logic [     WIDTH-1:0] read_data_o
);

  if (SHAPE == 0) begin : gen_64x21
    fakeram7_64x21 u_macro (
      .rd_out (read_data_o),
      .addr_in(addr_i),
      .we_in  (write_enable_i),
      .wd_in  (write_data_i),
      .clk    (clk_i),
      .ce_in  (enable_i)
    );
  end else if (SHAPE == 1) begin : gen_64x25
    fakeram7_64x25 u_macro (
      .rd_out (read_data_o),
      .addr_in(addr_i),
      .we_in  (write_enable_i),
      .wd_in  (write_data_i),
      .clk    (clk_i),
      .ce_in  (enable_i)
    );
  end else if (SHAPE == 2) begin : gen_64x28
    fakeram7_64x28 u_macro (
      .rd_out (read_data_o),
      .addr_in(addr_i),
      .we_in  (write_enable_i),
      .wd_in  (write_data_i),
      .clk    (clk_i),
      .ce_in  (enable_i)
    );
  end else if (SHAPE == 3) begin : gen_256x32
    fakeram7_256x32 u_macro (
      .rd_out (read_data_o),
      .addr_in(addr_i),
      .we_in  (write_enable_i),
      .wd_in  (write_data_i),
      .clk    (clk_i),
      .ce_in  (enable_i)
    );
  end else if (SHAPE == 4) begin : gen_128x64
    fakeram7_128x64 u_macro (
      .rd_out (read_data_o),
      .addr_in(addr_i),
      .we_in  (write_enable_i),
      .wd_in  (write_data_i),
      .clk    (clk_i),
      .ce_in  (enable_i)
    );
  end else if (SHAPE == 5) begin : gen_256x34
    fakeram7_256x34 u_macro (
      .rd_out (read_data_o),
      .addr_in(addr_i),
      .we_in  (write_enable_i),
      .wd_in  (write_data_i),
      .clk    (clk_i),
      .ce_in  (enable_i)
    );
  end else if (SHAPE == 6) begin : gen_64x256
    fakeram7_64x256 u_macro (
      .rd_out (read_data_o),
      .addr_in(addr_i),
      .we_in  (write_enable_i),
      .wd_in  (write_data_i),
      .clk    (clk_i),
      .ce_in  (enable_i)
    );
  end else if (SHAPE == 7) begin : gen_256x256
    fakeram7_256x256 u_macro (
      .rd_out (read_data_o),
      .addr_in(addr_i),
      .we_in  (write_enable_i),
      .wd_in  (write_data_i),
      .clk    (clk_i),
      .ce_in  (enable_i)
    );
  end else begin : gen_2048x39
    fakeram7_2048x39 u_macro (
      .rd_out (read_data_o),
      .addr_in(addr_i),
      .we_in  (write_enable_i),
      .wd_in  (write_data_i),
      .clk    (clk_i),
      .ce_in  (enable_i)
    );
  end

endmodule
