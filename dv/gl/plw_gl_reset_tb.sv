// Gate-level reset check

`timescale 1ps / 1ps

module plw_gl_reset_tb;
  import plw_pkg::*;

  localparam int unsigned HALF_PERIOD = 1356;
  localparam int unsigned RESET_CYCLES = 2;
  localparam int unsigned RELEASE_EDGES = 2;
  localparam int unsigned RUN_CYCLES = 200;

  logic clk;
  logic rst_n;
  plw_apb_req_t apb_req;
  plw_apb_rsp_t apb_rsp;
  plw_llr_req_t llr_req;
  plw_llr_rsp_t llr_rsp;
  plw_axi_req_t axi_req;
  plw_axi_rsp_t axi_rsp;
  plw_pwr_req_t pwr_req;
  plw_pwr_rsp_t pwr_rsp;
  logic irq;

  plw_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .test_enable_i(1'b0),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .llr_req_o    (llr_req),
      .llr_rsp_i    (llr_rsp),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .pwr_req_o    (pwr_req),
      .pwr_rsp_i    (pwr_rsp),
      .irq_o        (irq)
  );

  `include "plw_gl_probes.svh"

  localparam int unsigned PORT_COUNT = 8;
  localparam int unsigned CONTROL_COUNT = PORT_COUNT + CLOCK_GATE_COUNT;
  wire [CONTROL_COUNT-1:0] control;
  string control_name[CONTROL_COUNT];

  // Collect the control outputs, ports first
  assign control = {
    dec_clk_en,
    irq,
    pwr_req.valid,
    axi_req.b_ready,
    axi_req.w_valid,
    axi_req.aw_valid,
    llr_req.en,
    apb_rsp.pslverr,
    apb_rsp.pready
  };

  initial begin
    control_name[0] = "PREADY";
    control_name[1] = "PSLVERR";
    control_name[2] = "llr_req_o.en";
    control_name[3] = "AWVALID";
    control_name[4] = "WVALID";
    control_name[5] = "BREADY";
    control_name[6] = "pwr_req_o.valid";
    control_name[7] = "irq_o";
    for (int unsigned gate = 0; gate < CLOCK_GATE_COUNT; gate++) begin
      control_name[PORT_COUNT+gate] = {"clock enable of ", clock_gate_name(gate)};
    end
  end

  bit control_failed[CONTROL_COUNT];
  bit internal_failed[INTERNAL_COUNT];
  int unsigned checks_passed;
  int unsigned checks_failed;
  int unsigned cycle;
  int unsigned internal_checked;
  bit reset_seen;
  bit internal_reset;
  bit released;

  // Check a value, and name the first few failures
  task automatic check(bit ok, string message);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= 20) $display("FAIL cycle %0d: %s", cycle, message);
    end
  endtask

  // Check every control output once per cycle, and the internal nets after the release
  task automatic check_cycle();
    for (int unsigned index = 0; index < CONTROL_COUNT; index++) begin
      if (internal_reset && index < PORT_COUNT) begin
        check(control[index] === 1'b0, {control_name[index], " is not 0 in reset"});
        if (control[index] !== 1'b0) control_failed[index] = 1'b1;
      end else begin
        check(control[index] === 1'b0 || control[index] === 1'b1, {
              control_name[index], " is unknown"});
        if (control[index] !== 1'b0 && control[index] !== 1'b1) control_failed[index] = 1'b1;
      end
    end
    if (released) begin
      for (int unsigned index = 0; index < INTERNAL_COUNT; index++) begin
        check(!internal_unknown[index], {internal_name(index), " is unknown"});
        if (internal_unknown[index]) internal_failed[index] = 1'b1;
      end
      internal_checked++;
    end
  endtask

  // Clock
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Sample in the middle of every cycle
  always @(negedge clk) begin
    if (reset_seen) check_cycle();
  end

  initial begin
    // Hold the inputs idle: no APB transfer, AXI and power controller ready, LLR data zero
    apb_req = '0;
    llr_rsp = '0;
    axi_rsp = '0;
    axi_rsp.aw_ready = 1'b1;
    axi_rsp.w_ready = 1'b1;
    pwr_rsp.ready = 1'b1;
    rst_n = 1'bx;
    cycle = 0;
    internal_reset = 1'b1;
    released = 1'b0;
    $display("gl reset: %0d control outputs, %0d internal ready and valid nets", CONTROL_COUNT,
             INTERNAL_COUNT);

    // Assert the reset a quarter cycle in, from an unknown level
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    #1;
    reset_seen = 1'b1;
    check_cycle();
    $display("gl reset: rst_ni low at %0t ps", $time);

    // Release it on a falling edge, then wait out the synchronizer
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    @(negedge clk);
    #1;
    rst_n = 1'b1;
    released = 1'b1;
    $display("gl reset: rst_ni high at %0t ps after %0d rising edges", $time, RESET_CYCLES);
    repeat (RELEASE_EDGES) begin
      @(posedge clk);
      cycle++;
    end
    internal_reset = 1'b0;
    $display("gl reset: internal reset ends at cycle %0d", cycle);

    // Stay idle and keep checking
    repeat (RUN_CYCLES) begin
      @(posedge clk);
      cycle++;
      if (cycle % 50 == 0) $display("gl reset: cycle %0d, %0d failed", cycle, checks_failed);
    end
    @(negedge clk);
    #1;
    $display("gl reset: internal nets checked in %0d cycles", internal_checked);

    // Name every signal that failed at least once
    for (int unsigned index = 0; index < CONTROL_COUNT; index++) begin
      if (control_failed[index]) $display("gl reset: failed output %s", control_name[index]);
    end
    for (int unsigned index = 0; index < INTERNAL_COUNT; index++) begin
      if (internal_failed[index]) $display("gl reset: failed net %s", internal_name(index));
    end
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    $finish;
  end

endmodule
