// Integrated clock gate

module plw_clock_gate (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic enable_i,
  input  logic test_enable_i,
  output logic clk_o
);

  logic gate_enable;

  // Open the gate while the reset is asserted. In simulation a reset that starts low has no
  // falling edge, so the gated flops clear only on a clock edge, and no flop can hold the gate
  // open before the first edge. This is the one use of the reset outside a flop's reset pin.
  assign gate_enable = enable_i || !rst_ni;

`ifdef PLW_ASAP7_ICG

  // Map to the library clock gate, whose latch and AND are timed as one cell
  ICGx1_ASAP7_75t_R u_icg (
    .CLK (clk_i),
    .ENA (gate_enable),
    .SE  (test_enable_i),
    .GCLK(clk_o)
  );

`else

  logic enable_latch;

  // Latch the enable while the clock is low, as an ICG cell does. This is
  // the one intended latch of the design.
  always_latch begin
    if (!clk_i) begin
      enable_latch = gate_enable | test_enable_i;
    end
  end

  assign clk_o = clk_i & enable_latch;

`endif

endmodule
