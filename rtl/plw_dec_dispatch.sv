// Decoder core dispatch and outcome merge

module plw_dec_dispatch
  import plw_pkg::*;
#(
  parameter  int unsigned DEC_CORES         = DEC_CORES_MAX,
  parameter  int unsigned MERGE_DEPTH       = 2,
  localparam int unsigned CORE_WIDTH        = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1,
  localparam int unsigned ORDER_DEPTH       = DEC_CORES * (MERGE_DEPTH + 1),
  localparam int unsigned ORDER_PTR_WIDTH   = $clog2(ORDER_DEPTH),
  localparam int unsigned ORDER_COUNT_WIDTH = $clog2(ORDER_DEPTH + 1),
  localparam int unsigned MERGE_PTR_WIDTH   = $clog2(MERGE_DEPTH),
  localparam int unsigned MERGE_COUNT_WIDTH = $clog2(MERGE_DEPTH + 1)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  // Trial context pool
  input  logic          [NUM_CONTEXTS-1:0]      ctx_valid_i,
  input  plw_ctx_info_t [NUM_CONTEXTS-1:0]      ctx_info_i,
  output logic          [NUM_CONTEXTS-1:0]      ctx_release_o,
  // Cores
  output logic          [   DEC_CORES-1:0]      core_ctx_valid_o,
  output plw_ctx_info_t [   DEC_CORES-1:0]      core_ctx_info_o,
  output ctx_idx_t      [   DEC_CORES-1:0]      core_ctx_idx_o,
  input  logic          [   DEC_CORES-1:0]      core_ctx_release_i,
  input  logic          [   DEC_CORES-1:0]      core_outcome_valid_i,
  input  plw_outcome_t  [   DEC_CORES-1:0]      core_outcome_i,
  output logic          [   DEC_CORES-1:0]      core_outcome_ready_o,
  // Outcomes in issue order
  output logic                                  outcome_valid_o,
  output plw_outcome_t                          outcome_o,
  input  logic                                  outcome_ready_i
);

  typedef logic [CORE_WIDTH-1:0] core_idx_t;
  typedef logic [ORDER_PTR_WIDTH-1:0] order_ptr_t;
  typedef logic [ORDER_COUNT_WIDTH-1:0] order_count_t;
  typedef logic [MERGE_PTR_WIDTH-1:0] merge_ptr_t;
  typedef logic [MERGE_COUNT_WIDTH-1:0] merge_count_t;

  // Context and core ownership
  ctx_idx_t                           next_q;
  logic          [NUM_CONTEXTS-1:0]   ctx_bound_q;
  logic          [   DEC_CORES-1:0]   core_busy_q;
  ctx_idx_t      [   DEC_CORES-1:0]   core_idx_q;
  logic          [   DEC_CORES-1:0]   core_release;
  plw_ctx_info_t [   DEC_CORES-1:0]   core_info_q;

  // Order FIFO of core indices
  core_idx_t [ ORDER_DEPTH-1:0]       order_q;
  order_ptr_t                         order_wr_q;
  order_ptr_t                         order_rd_q;
  order_count_t                       order_count_q;

  // Merge buffers, one per core
  plw_outcome_t [DEC_CORES-1:0][MERGE_DEPTH-1:0] merge_q;
  merge_ptr_t   [DEC_CORES-1:0]                  merge_wr_q;
  merge_ptr_t   [DEC_CORES-1:0]                  merge_rd_q;
  merge_count_t [DEC_CORES-1:0]                  merge_count_q;
  logic         [DEC_CORES-1:0]                  merge_push;
  logic         [DEC_CORES-1:0]                  merge_pop;

  // Output register
  logic                               out_valid_q;
  plw_outcome_t                       out_q;

  // Pick the core for the oldest full context
  logic      head_ready;
  logic      head_one_core;
  logic      dispatch;
  core_idx_t dispatch_core;

  assign head_ready    = ctx_valid_i[next_q] && !ctx_bound_q[next_q];
  assign head_one_core = ctx_info_i[next_q].trial.one_core;

  always_comb begin
    dispatch      = 1'b0;
    dispatch_core = '0;
    for (int c = DEC_CORES - 1; c >= 0; c--) begin
      if (head_ready && !core_busy_q[c] && (c == 0 || !head_one_core)) begin
        dispatch      = 1'b1;
        dispatch_core = core_idx_t'(c);
      end
    end
  end

  // Forward each core's release to the context it holds
  assign core_release = core_busy_q & core_ctx_release_i;

  always_comb begin
    ctx_release_o = '0;
    for (int c = 0; c < DEC_CORES; c++) begin
      if (core_release[c]) begin
        ctx_release_o[core_idx_q[c]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q      <= '0;
      ctx_bound_q <= '0;
      core_busy_q <= '0;
      core_idx_q  <= '0;
    end else begin
      ctx_bound_q <= ctx_bound_q & ~ctx_release_o;
      core_busy_q <= core_busy_q & ~core_release;
      if (dispatch) begin
        next_q <= (next_q == ctx_idx_t'(NUM_CONTEXTS - 1)) ? '0 : next_q + 1'b1;
        ctx_bound_q[next_q] <= 1'b1;
        core_busy_q[dispatch_core] <= 1'b1;
        core_idx_q[dispatch_core] <= next_q;
      end
    end
  end

  // Copy each context as it is bound, to keep the context multiplexer out of the core's paths.
  // Rate recovery holds a bound context until its release, so the copy is loaded only here. It
  // is data that the core reads only while busy, so it has no reset.
  always_ff @(posedge clk_i) begin
    if (dispatch) begin
      core_info_q[dispatch_core] <= ctx_info_i[next_q];
    end
  end

  // Present each core its context
  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core
    assign core_ctx_valid_o[c] = core_busy_q[c];
    assign core_ctx_idx_o[c]   = core_idx_q[c];
    assign core_ctx_info_o[c]  = core_info_q[c];
  end

  // Rise one edge after reset release, so no ready shows while in reset
  logic reset_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  // Take finished outcomes while the own buffer has room
  for (genvar c = 0; c < DEC_CORES; c++) begin : g_ready
    assign core_outcome_ready_o[c] = reset_done_q
                                     && (merge_count_q[c] != merge_count_t'(MERGE_DEPTH));
  end

  assign merge_push = core_outcome_valid_i & core_outcome_ready_o;

  // Move the next outcome in issue order to the output register
  core_idx_t head_core;
  logic      merge_load;

  assign head_core  = order_q[order_rd_q];
  assign merge_load = (order_count_q != '0) && (merge_count_q[head_core] != '0)
                      && (!out_valid_q || outcome_ready_i);

  always_comb begin
    merge_pop = '0;
    merge_pop[head_core] = merge_load;
  end

  // Order FIFO
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_wr_q    <= '0;
      order_rd_q    <= '0;
      order_count_q <= '0;
    end else begin
      if (dispatch) begin
        order_wr_q <= (order_wr_q == order_ptr_t'(ORDER_DEPTH - 1)) ? '0 : order_wr_q + 1'b1;
      end
      if (merge_load) begin
        order_rd_q <= (order_rd_q == order_ptr_t'(ORDER_DEPTH - 1)) ? '0 : order_rd_q + 1'b1;
      end
      if (dispatch && !merge_load) begin
        order_count_q <= order_count_q + 1'b1;
      end else if (merge_load && !dispatch) begin
        order_count_q <= order_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dispatch) begin
      order_q[order_wr_q] <= dispatch_core;
    end
  end

  // Merge buffers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_wr_q    <= '0;
      merge_rd_q    <= '0;
      merge_count_q <= '0;
    end else begin
      for (int c = 0; c < DEC_CORES; c++) begin
        if (merge_push[c]) begin
          merge_wr_q[c] <= (merge_wr_q[c] == merge_ptr_t'(MERGE_DEPTH - 1))
                           ? '0 : merge_wr_q[c] + 1'b1;
        end
        if (merge_pop[c]) begin
          merge_rd_q[c] <= (merge_rd_q[c] == merge_ptr_t'(MERGE_DEPTH - 1))
                           ? '0 : merge_rd_q[c] + 1'b1;
        end
        if (merge_push[c] && !merge_pop[c]) begin
          merge_count_q[c] <= merge_count_q[c] + 1'b1;
        end else if (merge_pop[c] && !merge_push[c]) begin
          merge_count_q[c] <= merge_count_q[c] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < DEC_CORES; c++) begin
      if (merge_push[c]) begin
        merge_q[c][merge_wr_q[c]] <= core_outcome_i[c];
      end
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (merge_load) begin
      out_valid_q <= 1'b1;
    end else if (outcome_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_load) begin
      out_q <= merge_q[head_core][merge_rd_q[head_core]];
    end
  end

  assign outcome_valid_o = out_valid_q;
  assign outcome_o       = out_q;

  // Assertions
  initial begin
    assert (DEC_CORES inside {1, 2} && DEC_CORES <= DEC_CORES_MAX)
    else $fatal(1, "DEC_CORES must be 1 or 2");
    assert (MERGE_DEPTH >= 2)
    else $fatal(1, "MERGE_DEPTH must be at least 2");
  end

  // Number the trials in dispatch order and carry the number along with each outcome, for the
  // order assertion only
  typedef logic [7:0] number_t;

  number_t                                issue_number_q;
  number_t                                done_number_q;
  number_t                                out_number_q;
  number_t [DEC_CORES-1:0]                core_number_q;
  number_t [DEC_CORES-1:0][MERGE_DEPTH-1:0] merge_number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_number_q <= '0;
      done_number_q  <= '0;
      out_number_q   <= '0;
      core_number_q  <= '0;
      merge_number_q <= '0;
    end else begin
      if (dispatch) begin
        issue_number_q <= issue_number_q + 1'b1;
        core_number_q[dispatch_core] <= issue_number_q;
      end
      for (int c = 0; c < DEC_CORES; c++) begin
        if (merge_push[c]) begin
          merge_number_q[c][merge_wr_q[c]] <= core_number_q[c];
        end
      end
      if (merge_load) begin
        out_number_q <= merge_number_q[head_core][merge_rd_q[head_core]];
      end
      if (outcome_valid_o && outcome_ready_i) begin
        done_number_q <= done_number_q + 1'b1;
      end
    end
  end

  // Count the trials each core and its buffer hold
  logic [ORDER_COUNT_WIDTH:0] held;

  always_comb begin
    held = '0;
    for (int c = 0; c < DEC_CORES; c++) begin
      held += (ORDER_COUNT_WIDTH + 1)'(core_busy_q[c]) + (ORDER_COUNT_WIDTH + 1)'(merge_count_q[c]);
    end
  end

  plw_dispatch_outcome_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outcome_valid_o && !outcome_ready_i |=> outcome_valid_o && $stable(outcome_o))
  else $error("merged outcome changed before it was accepted");

  plw_dispatch_outcome_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    outcome_valid_o && outcome_ready_i |-> out_number_q == done_number_q)
  else $error("outcome %0d left the merge in place of %0d", out_number_q, done_number_q);

  plw_dispatch_order_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ORDER_COUNT_WIDTH + 1)'(order_count_q) == held)
  else $error("order FIFO does not match the trials in the cores and buffers");

  plw_dispatch_order_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch && !merge_load |-> order_count_q != order_count_t'(ORDER_DEPTH))
  else $error("order FIFO overflow");

  plw_dispatch_context_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ctx_bound_q & ~ctx_valid_i) == '0)
  else $error("bound context withdrawn before its release");

  plw_dispatch_release_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |ctx_release_o |=> (ctx_valid_i & $past(ctx_release_o)) == '0)
  else $error("released context still full in the next cycle");

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core_check
    plw_dispatch_core_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_ctx_valid_o[c] && !core_ctx_release_i[c]
      |=> core_ctx_valid_o[c] && $stable(core_ctx_idx_o[c]) && $stable(core_ctx_info_o[c]))
    else $error("core %0d lost its context before the release", c);

    plw_dispatch_core_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_busy_q[c] |-> core_info_q[c] == ctx_info_i[core_idx_q[c]])
    else $error("core %0d holds a copy that differs from context %0d", c, core_idx_q[c]);

    plw_dispatch_core_outcome_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_outcome_valid_i[c] && !core_outcome_ready_o[c]
      |=> core_outcome_valid_i[c] && $stable(core_outcome_i[c]))
    else $error("core %0d changed its outcome before it was taken", c);

    plw_dispatch_core_outcome_owned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_outcome_valid_i[c] |-> core_busy_q[c])
    else $error("core %0d gave an outcome with no context", c);

    plw_dispatch_core_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_ctx_release_i[c] |-> core_busy_q[c] && merge_push[c])
    else $error("core %0d released without handing over its outcome", c);

    plw_dispatch_no_stall :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      reset_done_q && merge_count_q[c] != merge_count_t'(MERGE_DEPTH) |-> core_outcome_ready_o[c])
    else $error("core %0d stalled with room in its buffer", c);

    for (genvar d = c + 1; d < DEC_CORES; d++) begin : g_pair
      plw_dispatch_context_exclusive :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        core_busy_q[c] && core_busy_q[d] |-> core_idx_q[c] != core_idx_q[d])
      else $error("context %0d bound to cores %0d and %0d", core_idx_q[c], c, d);
    end
  end

  plw_dispatch_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !outcome_valid_o && core_ctx_valid_o == '0
      && ctx_release_o == '0)
  else $error("dispatch active in reset");

endmodule
