// Path-metric sorter proof harness

module plw_pm_sort_formal
  import plw_pkg::*;
  import plw_dec_pkg::*;
#(
  parameter  int unsigned LIST_MAX   = plw_pkg::LIST_SIZE_MAX,
  // Run-time list size under proof, or 0 for any list size and candidate set
  parameter  int unsigned LIST_SIZE  = 0,
  // Metric range under proof, or 0 for every metric value
  parameter  int unsigned METRIC_SPAN = 0,
  localparam int unsigned CANDIDATES = 2 * LIST_MAX
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         valid_i,
  input logic        [CANDIDATES-1:0] cand_valid_i,
  input pm_t         [CANDIDATES-1:0] metric_i,
  input path_count_t                  keep_i
);

  logic                       valid;
  logic        [LIST_MAX-1:0] survivor_valid;
  cand_t       [LIST_MAX-1:0] survivor;
  pm_t         [LIST_MAX-1:0] metric;

  // Unit under proof
  // Yosys reads the unit on its own, with LIST_MAX set on its command line,
  // because the unit's assertions use implications that its proof front end
  // rejects. The override is therefore left to the simulator.
  plw_pm_sort #(
`ifndef FORMAL
    .LIST_MAX(LIST_MAX)
`endif
  ) u_sort (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .valid_i         (valid_i),
    .cand_valid_i    (cand_valid_i),
    .metric_i        (metric_i),
    .keep_i          (keep_i),
    .valid_o         (valid),
    .survivor_valid_o(survivor_valid),
    .survivor_o      (survivor),
    .metric_o        (metric)
  );

  // Delay the request by the sorter latency
  logic        [1:0]                 pipe_valid_q;
  logic        [1:0][CANDIDATES-1:0] pipe_cand_valid_q;
  pm_t         [1:0][CANDIDATES-1:0] pipe_metric_q;
  path_count_t [1:0]                 pipe_keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      pipe_cand_valid_q[0] <= cand_valid_i;
      pipe_metric_q[0]     <= metric_i;
      pipe_keep_q[0]       <= keep_i;
    end
    if (pipe_valid_q[0]) begin
      pipe_cand_valid_q[1] <= pipe_cand_valid_q[0];
      pipe_metric_q[1]     <= pipe_metric_q[0];
      pipe_keep_q[1]       <= pipe_keep_q[0];
    end
  end

  // Reference order on (metric, candidate index)
  logic        [CANDIDATES-1:0] ref_valid;
  pm_t         [CANDIDATES-1:0] ref_metric;
  path_count_t                  ref_keep;
  int unsigned                  ref_count;
  int unsigned                  kept_count;

  assign ref_valid  = pipe_cand_valid_q[1];
  assign ref_metric = pipe_metric_q[1];
  assign ref_keep   = pipe_keep_q[1];

  function automatic logic ahead(pm_t metric_a, cand_t index_a, pm_t metric_b, cand_t index_b);
    return (metric_a < metric_b) || (metric_a == metric_b && index_a < index_b);
  endfunction

  always_comb begin
    ref_count  = $countones(ref_valid);
    kept_count = (ref_count < int'(ref_keep)) ? ref_count : int'(ref_keep);
  end

  // Judge the survivor list
  logic count_ok;
  logic member_ok;
  logic order_ok;
  logic best_ok;

  always_comb begin
    cand_t last;
    pm_t   last_metric;
    logic  kept;

    count_ok    = 1'b1;
    member_ok   = 1'b1;
    order_ok    = 1'b1;
    best_ok     = 1'b1;
    last        = '0;
    last_metric = '0;

    // Check the valid prefix
    for (int t = 0; t < LIST_MAX; t++) begin
      if (survivor_valid[t] != (t < kept_count)) begin
        count_ok = 1'b0;
      end
    end

    // Check each survivor against its candidate
    for (int t = 0; t < LIST_MAX; t++) begin
      if (survivor_valid[t]) begin
        if (!ref_valid[survivor[t]] || metric[t] != ref_metric[survivor[t]]) begin
          member_ok = 1'b0;
        end
        last        = survivor[t];
        last_metric = metric[t];
      end
    end

    // Check strict order between neighbours
    for (int t = 1; t < LIST_MAX; t++) begin
      if (survivor_valid[t]
          && !ahead(metric[t-1], survivor[t-1], metric[t], survivor[t])) begin
        order_ok = 1'b0;
      end
    end

    // Check that every candidate left out sorts behind the last survivor
    for (int c = 0; c < CANDIDATES; c++) begin
      kept = 1'b0;
      for (int t = 0; t < LIST_MAX; t++) begin
        if (survivor_valid[t] && survivor[t] == cand_t'(c)) begin
          kept = 1'b1;
        end
      end
      if (ref_valid[c] && !kept && !ahead(last_metric, last, ref_metric[c], cand_t'(c))) begin
        best_ok = 1'b0;
      end
    end
  end

  // Count checked outputs
  int unsigned checks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_q <= 0;
    end else if (valid) begin
      checks_q <= checks_q + 1;
    end
  end

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Drive the sorter as the decoder does
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (valid_i) begin
      assume (keep_i != '0 && keep_i <= path_count_t'(LIST_MAX));
      if (LIST_SIZE != 0) begin
        assume (keep_i == path_count_t'(LIST_SIZE));
        assume ((cand_valid_i >> (2 * LIST_SIZE)) == '0);
      end
      if (METRIC_SPAN != 0) begin
        for (int c = 0; c < CANDIDATES; c++) begin
          assume (metric_i[c] < pm_t'(METRIC_SPAN));
        end
      end
    end
  end
`endif

  // Assertions
  // verible-verilog-format: off
  plw_formal_sort_latency :
  assert property (@(posedge clk_i) !rst_ni || valid == pipe_valid_q[1]);

  plw_formal_sort_count :
  assert property (@(posedge clk_i) !rst_ni || !valid || count_ok);

  plw_formal_sort_member :
  assert property (@(posedge clk_i) !rst_ni || !valid || member_ok);

  plw_formal_sort_order :
  assert property (@(posedge clk_i) !rst_ni || !valid || order_ok);

  plw_formal_sort_best :
  assert property (@(posedge clk_i) !rst_ni || !valid || best_ok);

`ifndef FORMAL
  plw_sort_keep_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> keep_i != '0 && keep_i <= path_count_t'(LIST_MAX));

  plw_sort_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##2 valid);

  plw_sort_no_spurious :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid |-> $past(valid_i, 2));

  plw_sort_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid |-> count_ok);

  plw_sort_member :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid |-> member_ok);

  plw_sort_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid |-> order_ok);

  plw_sort_best :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid |-> best_ok);
`endif
  // verible-verilog-format: on

endmodule
