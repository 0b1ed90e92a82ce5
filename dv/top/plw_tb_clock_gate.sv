// Decoder clock gate checker

module plw_tb_clock_gate
  import plw_pkg::*;
  import plw_tb_pkg::*;
(
    input logic               clk,
    input logic               in_reset,
    input logic               started,
    input logic               test_enable,
    input plw_apb_req_t       apb_req,
    input plw_apb_rsp_t       apb_rsp,
    input logic               gate_enable,
    input logic               gated_clock,
    input logic         [1:0] context_valid,
    input logic               decoder_busy,
    input logic               outcome_valid,
    input logic               abort_valid,
    input logic         [7:0] decoder_requests
);

  // Activity seen by the gate, per segment of the program and in all
  typedef struct {
    longint unsigned open_cycles;
    longint unsigned closed_cycles;
    longint unsigned forced_cycles;
    int unsigned closings;
    int unsigned expiries;
    int unsigned reopens;
    int unsigned changes;
    longint unsigned scan_idle_cycles;
    longint unsigned scan_busy_cycles;
    longint unsigned scan_alone_cycles;
    int unsigned scan_busy_changes;
  } activity_t;

  activity_t segment;
  activity_t total;

  // CLK_CTRL as written over APB
  logic force_clock;
  logic [7:0] holdoff;

  // Hold-off owed since the decoder last needed its clock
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

  // Decoder work in the cycle of the last abort written, without the abort term
  bit abort_seen;
  bit abort_work;
  longint unsigned abort_cycle;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result = old;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) result[8*b+:8] = data[8*b+:8];
    end
    return result;
  endfunction

  function automatic void count(ref activity_t activity, input bit open, input bit forced,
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
    needed   = $sampled(|context_valid || decoder_busy || outcome_valid || abort_valid);
    enable   = $sampled(gate_enable);
    requests = $sampled(|decoder_requests);
    write    = $sampled(apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready);
    abort_write = write && $sampled(!apb_rsp.pslverr && apb_req.paddr == REG_CTRL &&
                                    apb_req.pstrb[0] && apb_req.pwdata[2]);
    write    = write && $sampled(!apb_rsp.pslverr && apb_req.paddr == REG_CLK_CTRL);

    if (abort_write && !reset) begin
      abort_seen  = 1'b1;
      abort_work  = $sampled(|context_valid || decoder_busy || outcome_valid);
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
      count(segment, enable || scan, forced, closing, closing && was_holding,
            was_holding && needed, scan, needed, scan_alone, scan != was_scan);
      count(total, enable || scan, forced, closing, closing && was_holding, was_holding && needed,
            scan, needed, scan_alone, scan != was_scan);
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
             "decoder clock closed while a decoder unit requests %08b", $sampled(decoder_requests)
             ));
      // The probe is the enable pin of the gate cell, and test_enable_i enters at the cell's
      // own test input, so the scan term is checked on the gated clock below
      assure(enable === functional, $sformatf(
             "decoder clock enable %b, expected %b (work %b, FORCE_CLOCK %b, HOLDOFF %0d, %0d cycles after the last work, reset %b, test_enable_i %b)",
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
        segment.changes++;
        total.changes++;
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
          "decoder clock gave %0d edges in a cycle in which the rule gives %0d", gated_edges,
          edge_expected ? 1 : 0
          ));
    end
    gated_edges = 0;
  end

  // Describe the activity after its open cycles
  function automatic string describe(activity_t activity);
    return $sformatf(
        "%0d closed, %0d forced, %0d closings, %0d after hold-off, %0d reopened in hold-off, %0d HOLDOFF changes in hold-off, test_enable_i high in %0d idle and %0d busy cycles, %0d open for it alone, %0d changes of it in busy cycles",
        activity.closed_cycles, activity.forced_cycles, activity.closings, activity.expiries,
        activity.reopens, activity.changes, activity.scan_idle_cycles,
        activity.scan_busy_cycles, activity.scan_alone_cycles, activity.scan_busy_changes);
  endfunction

  // Program check: the gate was seen working since the last one
  function automatic void expect_activity(int unsigned line, int unsigned closings,
                                          int unsigned expiries, int unsigned reopens,
                                          int unsigned forced, int unsigned changes,
                                          int unsigned scan_idle, int unsigned scan_busy,
                                          int unsigned scan_alone, int unsigned scan_changes);
    $display("[%0d] clock gate: %0d cycles open, %s", cycle, segment.open_cycles,
             describe(segment));

    // Only restart the count when no minimum is given, because a check of zeros cannot fail
    if ((closings | expiries | reopens | forced | changes | scan_idle | scan_busy | scan_alone |
         scan_changes) == 0) begin
      segment = '{default: 0};
      return;
    end
    check(
        segment.closings >= closings && segment.expiries >= expiries &&
            segment.reopens >= reopens && segment.forced_cycles >= forced &&
            segment.changes >= changes && segment.scan_idle_cycles >= scan_idle &&
            segment.scan_busy_cycles >= scan_busy && segment.scan_alone_cycles >= scan_alone &&
            segment.scan_busy_changes >= scan_changes,
        $sformatf(
        "line %0d: clock gate activity below %0d closings, %0d after hold-off, %0d reopened, %0d forced, %0d changes, %0d idle and %0d busy cycles with test_enable_i high, %0d open for it alone, %0d changes of it in busy cycles",
        line,
        closings,
        expiries,
        reopens,
        forced,
        changes,
        scan_idle,
        scan_busy,
        scan_alone,
        scan_changes
        ));
    segment = '{default: 0};
  endfunction

  // Program check: the decoder had work, or none, when the last abort was written
  function automatic void expect_abort_work(int unsigned line, bit expected);
    string state;
    state = !abort_seen ? "not seen" : abort_work ? "with work" : "without work";
    $display("[%0d] abort written at cycle %0d, decoder %s", cycle, abort_cycle, state);
    check(abort_seen && abort_work == expected, $sformatf(
          "line %0d: the decoder had %s work when the abort was written", line,
          expected ? "no" : "some"));
    abort_seen = 1'b0;
  endfunction

  function automatic void report();
    $display("clock gate checked every cycle: %0d open, %s", total.open_cycles, describe(total));
  endfunction

endmodule
