// Path-metric sorter

module plw_pm_sort
  import plw_pkg::*;
  import plw_dec_pkg::*;
#(
  parameter  int unsigned LIST_MAX   = plw_pkg::LIST_SIZE_MAX,
  localparam int unsigned CANDIDATES = 2 * LIST_MAX,
  localparam int unsigned RANK_WIDTH = $clog2(CANDIDATES)
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         valid_i,
  input  logic        [CANDIDATES-1:0] cand_valid_i,
  input  pm_t         [CANDIDATES-1:0] metric_i,
  input  path_count_t                  keep_i,
  output logic                         valid_o,
  output logic        [  LIST_MAX-1:0] survivor_valid_o,
  output cand_t       [  LIST_MAX-1:0] survivor_o,
  output pm_t         [  LIST_MAX-1:0] metric_o
);

  // Compare stage
  logic                                         compare_valid_q;
  logic        [CANDIDATES-1:0]                 compare_cand_valid_q;
  pm_t         [CANDIDATES-1:0]                 compare_metric_q;
  path_count_t                                  compare_keep_q;
  logic        [CANDIDATES-1:0][CANDIDATES-1:0] before_d;
  logic        [CANDIDATES-1:0][CANDIDATES-1:0] before_q;

  // Find every candidate j that sorts ahead of candidate i
  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      for (int j = 0; j < CANDIDATES; j++) begin
        if (j < i) begin
          before_d[i][j] = cand_valid_i[j] && (metric_i[j] <= metric_i[i]);
        end else if (j > i) begin
          before_d[i][j] = cand_valid_i[j] && (metric_i[j] < metric_i[i]);
        end else begin
          before_d[i][j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_cand_valid_q <= '0;
    end else if (valid_i) begin
      compare_cand_valid_q <= cand_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      compare_metric_q <= metric_i;
      compare_keep_q <= keep_i;
      before_q <= before_d;
    end
  end

  // Rank and select stage
  logic  [CANDIDATES-1:0][RANK_WIDTH-1:0] rank;
  logic  [  LIST_MAX-1:0]                 select_valid;
  cand_t [  LIST_MAX-1:0]                 select_cand;
  pm_t   [  LIST_MAX-1:0]                 select_metric;

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      rank[i] = RANK_WIDTH'($countones(before_q[i]));
    end
  end

  // Pick the candidate of each rank below the list size
  always_comb begin
    for (int t = 0; t < LIST_MAX; t++) begin
      cand_t chosen;
      pm_t   chosen_metric;
      chosen = '0;
      chosen_metric = '0;
      for (int i = 0; i < CANDIDATES; i++) begin
        if (compare_cand_valid_q[i] && rank[i] == RANK_WIDTH'(t)) begin
          chosen = cand_t'(i);
          chosen_metric = compare_metric_q[i];
        end
      end
      select_cand[t] = chosen;
      select_metric[t] = chosen_metric;
      select_valid[t] = (path_count_t'(t) < compare_keep_q) &&
          (t < $countones(compare_cand_valid_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      survivor_valid_o <= '0;
    end else begin
      valid_o <= compare_valid_q;
      if (compare_valid_q) begin
        survivor_valid_o <= select_valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (compare_valid_q) begin
      survivor_o <= select_cand;
      metric_o   <= select_metric;
    end
  end

  // Assertions
  for (genvar t = 1; t < LIST_MAX; t++) begin : g_order
    plw_sort_metric_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && survivor_valid_o[t] |-> survivor_valid_o[t-1]
      && (metric_o[t-1] <= metric_o[t]))
    else $error("sorter output out of order at rank %0d", t);

    plw_sort_unique :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && survivor_valid_o[t] |-> survivor_o[t-1] != survivor_o[t])
    else $error("sorter picked one candidate twice at rank %0d", t);
  end

  plw_sort_keep_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> keep_i != '0 && keep_i <= path_count_t'(LIST_MAX))
  else $error("sorter keep count out of range");

  // Check from the second edge in reset, because a reset that is already low at power-up has
  // no falling edge in simulation and only the first edge clears the flops
  plw_sort_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !valid_o && survivor_valid_o == '0)
  else $error("sorter output valid in reset");

endmodule
