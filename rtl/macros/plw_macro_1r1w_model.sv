// One-read one-write fakeregfile macro model

module plw_macro_1r1w_model #(
  parameter string NAME = "fakeregfile",
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
  input  logic                  rclk,
  input  logic                  wclk,
  input  logic                  ren_in,
  input  logic [ADDR_WIDTH-1:0] raddr_in,
  input  logic                  wen_in,
  input  logic [ADDR_WIDTH-1:0] waddr_in,
  input  logic [     WIDTH-1:0] wdata_in,
  input  logic [     WIDTH-1:0] wmask_in,
  output logic [     WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read one word. A read of the row written at the same edge returns the old word, as the
  // platform's model of the macro does. The output is unknown after a cycle without a read.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  plw_macro_1r1w_known :
  assert property (@(posedge wclk) !$isunknown(wen_in) && (wen_in -> !$isunknown(waddr_in)))
  else $error("%s: unknown write enable or address", NAME);
  plw_macro_1r1w_read_known :
  assert property (@(posedge rclk) !$isunknown(ren_in) && (ren_in -> !$isunknown(raddr_in)))
  else $error("%s: unknown read enable or address", NAME);

endmodule
