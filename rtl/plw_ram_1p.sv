// Single-port RAM wrapper

module plw_ram_1p #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                  clk_i,
  input  logic                  enable_i,
  input  logic                  write_enable_i,
  input  logic [ADDR_WIDTH-1:0] addr_i,
  input  logic [WIDTH-1:0]      write_data_i,
  output logic [WIDTH-1:0]      read_data_o
);

  // Behavioural model of a fakeram macro: one access per cycle, no write mask
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      if (write_enable_i) begin
        mem[addr_i] <= write_data_i;
      end else begin
        read_data_o <= mem[addr_i];
      end
    end
  end

endmodule
