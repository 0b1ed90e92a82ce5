// One-port fakeram macro model

module plw_macro_1p_model #(
  parameter string NAME = "fakeram",
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
  input  logic                  clk,
  input  logic                  ce_in,
  input  logic                  we_in,
  input  logic [ADDR_WIDTH-1:0] addr_in,
  input  logic [     WIDTH-1:0] wd_in,
  output logic [     WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write or read one word. The output is valid only in the cycle after a read and is
  // driven unknown after a write or an idle cycle, so a reader that expects it held fails.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  plw_macro_1p_known :
  assert property (@(posedge clk) !$isunknown(ce_in) && (ce_in -> !$isunknown({we_in, addr_in})))
  else $error("%s: unknown enable or address", NAME);

endmodule
