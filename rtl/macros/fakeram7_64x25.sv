// Model of the fakeram7_64x25 macro

module fakeram7_64x25 (
  output logic [24:0] rd_out,
  input  logic [ 5:0] addr_in,
  input  logic        we_in,
  input  logic [24:0] wd_in,
  input  logic        clk,
  input  logic        ce_in
);

  plw_macro_1p_model #(
    .NAME ("fakeram7_64x25"),
    .DEPTH(64),
    .WIDTH(25)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
