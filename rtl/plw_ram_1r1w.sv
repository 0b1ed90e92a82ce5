// Two-port RAM wrapper, one read and one write port

module plw_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                  clk_i,
  input  logic                  write_enable_i,
  input  logic [ADDR_WIDTH-1:0] write_addr_i,
  input  logic [WIDTH-1:0]      write_data_i,
  input  logic                  read_enable_i,
  input  logic [ADDR_WIDTH-1:0] read_addr_i,
  output logic [WIDTH-1:0]      read_data_o
);

  // Behavioural model of a fakeregfile macro: registered read, write-first
  // is not guaranteed, so a read of the address written in the same cycle
  // returns the old word.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (write_enable_i) begin
      mem[write_addr_i] <= write_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_enable_i) begin
      read_data_o <= mem[read_addr_i];
    end
  end

endmodule
