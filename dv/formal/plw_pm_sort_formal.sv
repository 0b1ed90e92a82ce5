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
  // Proof part: 0 for the survivors alone, 1 for the survivors with the rank facts assumed,
  // 2 for the rank order and 3 for the rank count
  parameter  int unsigned PART        = 0,
  localparam int unsigned CANDIDATES  = 2 * LIST_MAX,
  localparam int unsigned RANK_WIDTH  = $clog2(CANDIDATES)
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         valid_i,
  input logic        [CANDIDATES-1:0] cand_valid_i,
  input pm_t         [CANDIDATES-1:0] metric_i,
  input path_count_t                  keep_i
);

  localparam int unsigned PART_WHOLE     = 0;
  localparam int unsigned PART_SURVIVORS = 1;
  localparam int unsigned PART_ORDER     = 2;
  localparam int unsigned PART_COUNT     = 3;

  logic                       valid;
  logic        [LIST_MAX-1:0] survivor_valid;
  cand_t       [LIST_MAX-1:0] survivor;
  pm_t         [LIST_MAX-1:0] metric;

  // Compare stage of the unit
  logic                                  stage_valid;
  logic [CANDIDATES-1:0]                 stage_cand_valid;
  pm_t  [CANDIDATES-1:0]                 stage_metric;
  logic [CANDIDATES-1:0][CANDIDATES-1:0] stage_before;
  logic [CANDIDATES-1:0][RANK_WIDTH-1:0] stage_rank;

  // Unit under proof
  // Yosys reads the unit on its own, with LIST_MAX set on its command line,
  // because the unit's assertions use implications that its proof front end
  // rejects. The override is therefore left to the simulator. In the proof,
  // the compare stage and the ranks are made ports of the unit by expose.
  plw_pm_sort #(
`ifndef FORMAL
    .LIST_MAX(LIST_MAX)
`endif
  ) u_sort (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .valid_i             (valid_i),
    .cand_valid_i        (cand_valid_i),
    .metric_i            (metric_i),
    .keep_i              (keep_i),
    .valid_o             (valid),
    .survivor_valid_o    (survivor_valid),
    .survivor_o          (survivor),
`ifdef FORMAL
    .compare_valid_q     (stage_valid),
    .compare_cand_valid_q(stage_cand_valid),
    .compare_metric_q    (stage_metric),
    .before_q            (stage_before),
    .rank                (stage_rank),
`endif
    .metric_o            (metric)
  );

`ifndef FORMAL
  assign stage_valid      = u_sort.compare_valid_q;
  assign stage_cand_valid = u_sort.compare_cand_valid_q;
  assign stage_metric     = u_sort.compare_metric_q;
  assign stage_before     = u_sort.before_q;
  assign stage_rank       = u_sort.rank;
`endif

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

  // Judge the compare stage
  logic rank_order_ok;
  logic rank_total_ok;
  logic rank_grows_ok;
  logic rank_range_ok;
  logic rank_onto_ok;

  always_comb begin
    int unsigned stage_count;
    logic        taken;

    rank_order_ok = 1'b1;
    rank_total_ok = 1'b1;
    rank_grows_ok = 1'b1;
    rank_range_ok = 1'b1;
    rank_onto_ok  = 1'b1;
    stage_count   = $countones(stage_cand_valid);

    // Check each flag against the order of its two candidates
    for (int i = 0; i < CANDIDATES; i++) begin
      for (int j = 0; j < CANDIDATES; j++) begin
        if (stage_before[i][j] != (i != j && stage_cand_valid[j]
            && ahead(stage_metric[j], cand_t'(j), stage_metric[i], cand_t'(i)))) begin
          rank_order_ok = 1'b0;
        end
      end
    end

    // Check that the flags form a strict total order on the valid candidates
    for (int i = 0; i < CANDIDATES; i++) begin
      if (stage_before[i][i]) begin
        rank_total_ok = 1'b0;
      end
      for (int j = 0; j < CANDIDATES; j++) begin
        if (stage_before[i][j] && !stage_cand_valid[j]) begin
          rank_total_ok = 1'b0;
        end
        if (i != j && stage_cand_valid[i] && stage_cand_valid[j]
            && stage_before[i][j] == stage_before[j][i]) begin
          rank_total_ok = 1'b0;
        end
        if (stage_before[i][j] && (stage_before[j] & ~stage_before[i]) != '0) begin
          rank_total_ok = 1'b0;
        end
      end
    end

    // Check that ranks rise along the order and stay below the candidate count
    for (int i = 0; i < CANDIDATES; i++) begin
      for (int j = 0; j < CANDIDATES; j++) begin
        if (stage_cand_valid[i] && stage_cand_valid[j] && stage_before[i][j]
            && stage_rank[j] >= stage_rank[i]) begin
          rank_grows_ok = 1'b0;
        end
      end
      if (stage_cand_valid[i] && int'(stage_rank[i]) >= stage_count) begin
        rank_range_ok = 1'b0;
      end
    end

    // Check that each rank below the candidate count is taken
    for (int t = 0; t < CANDIDATES; t++) begin
      taken = 1'b0;
      for (int i = 0; i < CANDIDATES; i++) begin
        if (stage_cand_valid[i] && stage_rank[i] == RANK_WIDTH'(t)) begin
          taken = 1'b1;
        end
      end
      if (t < stage_count && !taken) begin
        rank_onto_ok = 1'b0;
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

  // Take the rank facts as given
  // The order and count parts prove three of them. The fourth, that every rank
  // below the count is taken, follows because the ranks of the valid candidates
  // differ and lie below the count. The count part cuts the flags free, so it
  // assumes only the strict total order that the order fact implies.
  always_comb begin
    if (rst_ni && stage_valid) begin
      if (PART == PART_SURVIVORS) begin
        assume (rank_order_ok && rank_grows_ok && rank_range_ok && rank_onto_ok);
      end
      if (PART == PART_COUNT) begin
        assume (rank_total_ok);
      end
    end
  end
`endif

  // Select the properties of the proof part, all of them in simulation
`ifdef FORMAL
  localparam bit SIMULATION = 1'b0;
`else
  localparam bit SIMULATION = 1'b1;
`endif
  localparam bit CHECK_SURVIVORS = SIMULATION || PART == PART_WHOLE || PART == PART_SURVIVORS;
  localparam bit CHECK_ORDER     = SIMULATION || PART == PART_ORDER;
  localparam bit CHECK_COUNT     = SIMULATION || PART == PART_COUNT;

  // Assertions
  // verible-verilog-format: off
  if (CHECK_SURVIVORS) begin : g_survivors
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
  end

  if (CHECK_ORDER) begin : g_rank_order
    plw_formal_sort_rank_order :
    assert property (@(posedge clk_i) !rst_ni || !stage_valid || rank_order_ok);
  end

  if (CHECK_COUNT) begin : g_rank_count
    plw_formal_sort_rank_grows :
    assert property (@(posedge clk_i) !rst_ni || !stage_valid || rank_grows_ok);

    plw_formal_sort_rank_range :
    assert property (@(posedge clk_i) !rst_ni || !stage_valid || rank_range_ok);
  end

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

  plw_sort_rank_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid |-> rank_order_ok);

  plw_sort_rank_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid |-> rank_total_ok);

  plw_sort_rank_grows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid |-> rank_grows_ok);

  plw_sort_rank_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid |-> rank_range_ok);

  plw_sort_rank_onto :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid |-> rank_onto_ok);
`endif
  // verible-verilog-format: on

endmodule
