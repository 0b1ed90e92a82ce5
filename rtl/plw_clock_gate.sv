// Integrated clock gate

module plw_clock_gate (
  input  logic clk_i,
  input  logic enable_i,
  input  logic test_enable_i,
  output logic clk_o
);

`ifdef PLW_ASAP7_ICG

  // Map to the library clock gate, whose latch and AND are timed as one cell
  ICGx1_ASAP7_75t_R u_icg (
    .CLK (clk_i),
    .ENA (enable_i),
    .SE  (test_enable_i),
    .GCLK(clk_o)
  );

`else

  logic enable_latch;

  // Latch the enable while the clock is low, as an ICG cell does. This is
  // the one intended latch of the design.
  always_latch begin
    if (!clk_i) begin
      enable_latch = enable_i | test_enable_i;
    end
  end

  assign clk_o = clk_i & enable_latch;

`endif

endmodule
