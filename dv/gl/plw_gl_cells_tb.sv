// Check of the cycle models of the sequential cells against the ASAP7 library's models
//
// make gl-cells compiles the cycle models renamed with the suffix _cycle next to the
// library's models and drives both with the same random inputs. Inputs change only while
// the clock is steady, as they do in the synchronous netlist, and SETN and RESETN are never
// low together (the cycle model stops a run where they are). Every output is compared after
// each input change and each clock edge, wherever the library's output is known.

`timescale 1ns / 10ps

module plw_gl_cells_tb;
  localparam int unsigned ROUNDS = 20000;
  // Checks with a known library output needed before a pass: the flops are X only before
  // their first clock or reset
  localparam int unsigned MIN_CHECKS = 5 * ROUNDS;

  reg clk;
  reg d;
  reg resetn;
  reg setn;
  reg ena;
  reg se;

  wire asr_qn_lib;
  wire asr_qn_cycle;
  wire dff_q_lib;
  wire dff_q_cycle;
  wire icg_gclk_lib;
  wire icg_gclk_cycle;

  DFFASRHQNx1_ASAP7_75t_R u_asr_lib (
      .QN    (asr_qn_lib),
      .D     (d),
      .RESETN(resetn),
      .SETN  (setn),
      .CLK   (clk)
  );
  DFFASRHQNx1_ASAP7_75t_R_cycle u_asr_cycle (
      .QN    (asr_qn_cycle),
      .D     (d),
      .RESETN(resetn),
      .SETN  (setn),
      .CLK   (clk)
  );
  DFFHQx4_ASAP7_75t_R u_dff_lib (
      .Q  (dff_q_lib),
      .D  (d),
      .CLK(clk)
  );
  DFFHQx4_ASAP7_75t_R_cycle u_dff_cycle (
      .Q  (dff_q_cycle),
      .D  (d),
      .CLK(clk)
  );
  ICGx1_ASAP7_75t_R u_icg_lib (
      .GCLK(icg_gclk_lib),
      .ENA (ena),
      .SE  (se),
      .CLK (clk)
  );
  ICGx1_ASAP7_75t_R_cycle u_icg_cycle (
      .GCLK(icg_gclk_cycle),
      .ENA (ena),
      .SE  (se),
      .CLK (clk)
  );

  int unsigned checks;
  int unsigned failed;
  int unsigned resets_seen;
  int unsigned sets_seen;
  int unsigned gated_seen;

  task automatic compare_one(input string name, input logic lib, input logic cycle);
    if (lib !== 1'bx && lib !== 1'bz) begin
      checks++;
      if (cycle !== lib) begin
        failed++;
        if (failed <= 10) begin
          $display("gl-cells %0t: %s library %b, cycle model %b (clk %b d %b resetn %b setn %b ena %b se %b)",
                   $time, name, lib, cycle, clk, d, resetn, setn, ena, se);
        end
      end
    end
  endtask

  task automatic compare_all();
    #0.1;
    compare_one("DFFASRHQNx1 QN", asr_qn_lib, asr_qn_cycle);
    compare_one("DFFHQx4 Q", dff_q_lib, dff_q_cycle);
    compare_one("ICGx1 GCLK", icg_gclk_lib, icg_gclk_cycle);
  endtask

  // Draw the asynchronous controls, never both low, and count each kind
  task automatic draw_controls();
    int unsigned pick;
    pick = $urandom_range(15);
    resetn = (pick != 0);
    setn = (pick != 1);
    resets_seen += (pick == 0);
    sets_seen += (pick == 1);
  endtask

  initial begin
    checks = 0;
    failed = 0;
    resets_seen = 0;
    sets_seen = 0;
    gated_seen = 0;
    clk = 1'b0;
    d = 1'b0;
    resetn = 1'b0;
    setn = 1'b1;
    ena = 1'b0;
    se = 1'b0;
    #1;
    resetn = 1'b1;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      // Clock low: new data, enables and controls
      #1;
      d = $urandom_range(1);
      ena = $urandom_range(1);
      se = ($urandom_range(7) == 0);
      gated_seen += (!ena && !se);
      draw_controls();
      compare_all();
      #1;
      clk = 1'b1;
      compare_all();
      // Clock high: new data and controls, which the flops must not take until the next edge
      #1;
      d = $urandom_range(1);
      ena = $urandom_range(1);
      se = ($urandom_range(7) == 0);
      compare_all();
      #1;
      draw_controls();
      compare_all();
      #1;
      clk = 1'b0;
      compare_all();
    end
    $display("gl-cells: %0d rounds, %0d resets, %0d sets, %0d gated cycles", ROUNDS, resets_seen,
             sets_seen, gated_seen);
    if (checks < MIN_CHECKS) begin
      $display("gl-cells: only %0d checks had a known library output, %0d needed", checks,
               MIN_CHECKS);
      failed++;
    end
    $display("%0d passed, %0d failed", checks - failed, failed);
    $finish;
  end
endmodule
