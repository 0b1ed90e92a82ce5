// Cycle models of the three ASAP7 sequential cells that the make synth-top netlist uses,
// for the Verilator run of make gl-top
//
// The library's own models build each flop and latch from a UDP table with a timing-check
// notifier input. Verilator turns every notifier into an event trigger of its own, so the
// two-path netlist evaluated about 45,700 triggers in each step and ran too slowly to finish
// a top-level case. These models give each cell's function with no notifier. make gl-cells
// compares them with the library's models in Icarus, and make gl-reset keeps the library's
// models, because it checks the X behaviour that these two-state models cannot show.

`timescale 1ns / 10ps

// Flop with QN = !D after a rising clock, an active-low reset (QN = 1) and an active-low set
// (QN = 0) that wins over the reset. The netlist ties SETN high. The library cell keeps its
// state when the set rises while the reset is still low, which this model does not, so a
// run fails if the set and the reset are ever low together.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= !D;
    end
  end

  always @(RESETN or SETN) begin
    if (!RESETN && !SETN) begin
      $error("DFFASRHQNx1: SETN and RESETN low together, beyond this cycle model");
    end
  end
endmodule

// Flop with Q = D after a rising clock
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) begin
    Q <= D;
  end
endmodule

// Clock gate: a latch, open while CLK is low, holds ENA or SE, and GCLK is CLK and the latch
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable_latch;

  always @(CLK or ENA or SE) begin
    if (!CLK) begin
      enable_latch = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_latch;
endmodule
