// Model of the fakeram7_256x34 macro

module fakeram7_256x34 (
  output logic [33:0] rd_out,
  input  logic [ 7:0] addr_in,
  input  logic        we_in,
  input  logic [33:0] wd_in,
  input  logic        clk,
  input  logic        ce_in
);

  plw_macro_1p_model #(
    .NAME ("fakeram7_256x34"),
    .DEPTH(256),
    .WIDTH(34)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
