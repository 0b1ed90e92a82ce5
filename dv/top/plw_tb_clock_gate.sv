// Decoder clock gate checker

module plw_tb_clock_gate
  import plw_pkg::*;
  import plw_tb_pkg::*;
#(
    parameter int unsigned CORE = 0,
    parameter int unsigned REQUESTS = 1
) (
    input logic                clk,
    input logic                in_reset,
    input logic                started,
    input logic                test_enable,
    input plw_apb_req_t        apb_req,
    input plw_apb_rsp_t        apb_rsp,
    input logic                gate_enable,
    input logic                gated_clock,
    input logic                context_valid,
    input logic                decoder_busy,
    input logic                outcome_valid,
    input logic                abort_valid,
    input logic [REQUESTS-1:0] decoder_requests
);

  // CLK_CTRL as written over APB
  logic force_clock;
  logic [7:0] holdoff;

  // Hold-off owed since the core last needed its clock
  bit need_seen;
  int unsigned since_need;
  logic [7:0] holdoff_at_need;
  bit was_open;
  bit was_holding;
  bit was_scan;

  // Gated edges expected and seen since the last falling edge
  bit edge_expected;
  bit edge_checked;
  int unsigned gated_edges;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result = old;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) result[8*b+:8] = data[8*b+:8];
    end
    return result;
  endfunction

  function automatic void count(ref gate_activity_t activity, input bit open, input bit forced,
                                input bit closing, input bit expiry, input bit reopen,
                                input bit scan, input bit needed, input bit scan_alone,
                                input bit scan_change);
    if (open) activity.open_cycles++;
    else activity.closed_cycles++;
    if (forced) activity.forced_cycles++;
    if (closing) activity.closings++;
    if (expiry) activity.expiries++;
    if (reopen) activity.reopens++;
    if (scan && needed) activity.scan_busy_cycles++;
    if (scan && !needed) activity.scan_idle_cycles++;
    if (scan_alone) activity.scan_alone_cycles++;
    if (scan_change && needed) activity.scan_busy_changes++;
  endfunction

  // Check the enable of the cycle that ends at this edge against the rule
  always @(posedge clk) begin
    bit reset;
    bit needed;
    bit holding;
    bit functional;
    bit expected;
    bit forced;
    bit scan;
    bit scan_alone;
    bit closing;
    logic enable;
    bit requests;
    bit write;
    bit abort_write;
    logic [31:0] word;
    reset    = $sampled(in_reset);
    scan     = $sampled(test_enable);
    needed   = $sampled(context_valid || decoder_busy || outcome_valid || abort_valid);
    enable   = $sampled(gate_enable);
    requests = $sampled(|decoder_requests);
    write    = $sampled(apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready);
    abort_write = write && $sampled(!apb_rsp.pslverr && apb_req.paddr == REG_CTRL &&
                                    apb_req.pstrb[0] && apb_req.pwdata[2]);
    write    = write && $sampled(!apb_rsp.pslverr && apb_req.paddr == REG_CLK_CTRL);

    if (abort_write && !reset) begin
      abort_seen = 1'b1;
      abort_work[CORE] = $sampled(context_valid || decoder_busy || outcome_valid);
      abort_cycle = cycle;
    end

    if (reset) begin
      force_clock     = 1'b0;
      holdoff         = '0;
      need_seen       = 1'b0;
      holdoff_at_need = '0;
      was_open        = 1'b1;
      was_holding     = 1'b0;
      functional      = 1'b1;
      expected        = 1'b1;
    end else begin
      holding    = !needed && need_seen && since_need + 1 <= holdoff_at_need;
      functional = force_clock || needed || holding;
      expected   = functional || scan;
      forced     = enable && force_clock && !needed && !holding;
      scan_alone = scan && !functional;
      closing    = was_open && !(enable || scan);
      count(gate_segment[CORE], enable || scan, forced, closing, closing && was_holding,
            was_holding && needed, scan, needed, scan_alone, scan != was_scan);
      count(gate_total[CORE], enable || scan, forced, closing, closing && was_holding,
            was_holding && needed, scan, needed, scan_alone, scan != was_scan);
      if (needed) begin
        need_seen       = 1'b1;
        since_need      = 0;
        holdoff_at_need = holdoff;
      end else if (since_need < 256) begin
        since_need++;
      end
      was_open    = enable || scan;
      was_holding = holding;
    end
    was_scan = scan;

    if ($sampled(started)) begin
      assure(enable || !requests, $sformatf(
             "clock of core %0d closed while a decoder unit requests %b", CORE,
             $sampled(decoder_requests)));
      // The probe is the enable pin of the gate cell, and test_enable_i enters at the cell's
      // own test input, so the scan term is checked on the gated clock below
      assure(enable === functional, $sformatf(
             "clock enable of core %0d %b, expected %b (work %b, FORCE_CLOCK %b, HOLDOFF %0d, %0d cycles after the last work, reset %b, test_enable_i %b)",
             CORE,
             enable,
             functional,
             needed,
             force_clock,
             holdoff_at_need,
             since_need,
             reset,
             scan
             ));
    end

    // Take a CLK_CTRL write that completes at this edge
    if (write && !reset) begin
      word = merge({16'h0, holdoff, 7'h0, force_clock}, $sampled(apb_req.pwdata),
                   $sampled(apb_req.pstrb));
      if (was_holding && word[15:8] != holdoff) begin
        gate_segment[CORE].changes++;
        gate_total[CORE].changes++;
      end
      force_clock = word[0];
      holdoff     = word[15:8];
    end

    edge_expected = expected;
    edge_checked  = $sampled(started);
  end

  // Check that the gated clock rose at this edge exactly when the rule opened the gate
  always @(posedge gated_clock) gated_edges++;

  always @(negedge clk) begin
    if (edge_checked) begin
      assure(
          gated_edges == (edge_expected ? 1 : 0), $sformatf(
          "clock of core %0d gave %0d edges in a cycle in which the rule gives %0d", CORE,
          gated_edges, edge_expected ? 1 : 0
          ));
    end
    gated_edges = 0;
  end

endmodule
