// Decoder dispatch and merge proof harness

module plw_dec_dispatch_formal
  import plw_pkg::*;
#(
  parameter int unsigned DEC_CORES   = 2,
  parameter int unsigned MERGE_DEPTH = 2,
  // Property group of a proof task: 0 all, 1 dispatch, 2 merge
  parameter int unsigned GROUP       = 0
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  // Context pool
  input logic                 fill_i,
  input logic                 fill_one_core_i,
  input logic                 pick_first_i,
  input logic                 pick_second_i,
  // Cores
  input logic [DEC_CORES-1:0] core_done_i,
  // Merged outcomes
  input logic                 outcome_ready_i
);

  // Occupancy of one core's merge buffer and the output register
  typedef logic [2:0] count_t;

  // Pool, filled in order. Two chosen trials, the first filled before the second, carry a mark
  // each, so that any pair of trials can be followed.
  logic          [NUM_CONTEXTS-1:0] full_q;
  logic          [NUM_CONTEXTS-1:0] one_core_q;
  logic          [NUM_CONTEXTS-1:0] first_q;
  logic          [NUM_CONTEXTS-1:0] second_q;
  ctx_idx_t                         fill_ptr_q;
  logic                             fill;
  logic                             pick_first;
  logic                             pick_second;
  logic          [NUM_CONTEXTS-1:0] ctx_release;
  plw_ctx_info_t [NUM_CONTEXTS-1:0] ctx_info;

  assign fill = fill_i && !full_q[fill_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q     <= '0;
      one_core_q <= '0;
      first_q    <= '0;
      second_q   <= '0;
      fill_ptr_q <= '0;
    end else begin
      full_q <= full_q & ~ctx_release;
      if (fill) begin
        full_q[fill_ptr_q]     <= 1'b1;
        one_core_q[fill_ptr_q] <= fill_one_core_i;
        first_q[fill_ptr_q]    <= pick_first;
        second_q[fill_ptr_q]   <= pick_second;
        fill_ptr_q             <= fill_ptr_q + 1'b1;
      end
    end
  end

  // Change a descriptor only at its fill, so that it holds from valid to release as rate
  // recovery guarantees. The copy that the dispatch keeps of a bound context relies on this.
  always_comb begin
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      ctx_info[i] = '0;
      ctx_info[i].trial.cand_idx[0] = first_q[i];
      ctx_info[i].trial.cand_idx[1] = second_q[i];
      ctx_info[i].trial.one_core = one_core_q[i];
    end
  end

  // Unit under proof
  logic          [DEC_CORES-1:0] core_ctx_valid;
  plw_ctx_info_t [DEC_CORES-1:0] core_ctx_info;
  ctx_idx_t      [DEC_CORES-1:0] core_ctx_idx;
  logic          [DEC_CORES-1:0] core_release;
  logic          [DEC_CORES-1:0] core_outcome_valid;
  plw_outcome_t  [DEC_CORES-1:0] core_outcome;
  logic          [DEC_CORES-1:0] core_outcome_ready;
  logic                          outcome_valid;
  plw_outcome_t                  outcome;

  localparam int unsigned ORDER_DEPTH = DEC_CORES * (MERGE_DEPTH + 1);
  localparam int unsigned CORE_WIDTH = (DEC_CORES > 1) ? $clog2(DEC_CORES) : 1;
  localparam int unsigned ORDER_PTR_WIDTH = $clog2(ORDER_DEPTH);
  localparam int unsigned ORDER_COUNT_WIDTH = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned MERGE_PTR_WIDTH = $clog2(MERGE_DEPTH);
  localparam int unsigned MERGE_COUNT_WIDTH = $clog2(MERGE_DEPTH + 1);

  ctx_idx_t                                                   dut_next;
  logic         [NUM_CONTEXTS-1:0]                            dut_bound;
  logic         [ ORDER_DEPTH-1:0][     CORE_WIDTH-1:0]       dut_order;
  logic         [ORDER_PTR_WIDTH-1:0]                         dut_order_rd;
  logic         [ORDER_PTR_WIDTH-1:0]                         dut_order_wr;
  logic         [ORDER_COUNT_WIDTH-1:0]                       dut_order_count;
  plw_outcome_t [   DEC_CORES-1:0][    MERGE_DEPTH-1:0]       dut_merge;
  logic         [   DEC_CORES-1:0][MERGE_PTR_WIDTH-1:0]       dut_merge_rd;
  logic         [   DEC_CORES-1:0][MERGE_PTR_WIDTH-1:0]       dut_merge_wr;
  logic         [   DEC_CORES-1:0][MERGE_COUNT_WIDTH-1:0]     dut_merge_count;

  plw_dec_dispatch #(
`ifndef FORMAL
    .DEC_CORES  (DEC_CORES),
    .MERGE_DEPTH(MERGE_DEPTH)
`endif
  ) u_dut (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .ctx_valid_i         (full_q),
    .ctx_info_i          (ctx_info),
    .ctx_release_o       (ctx_release),
    .core_ctx_valid_o    (core_ctx_valid),
    .core_ctx_info_o     (core_ctx_info),
    .core_ctx_idx_o      (core_ctx_idx),
    .core_ctx_release_i  (core_release),
    .core_outcome_valid_i(core_outcome_valid),
    .core_outcome_i      (core_outcome),
    .core_outcome_ready_o(core_outcome_ready),
    .outcome_valid_o     (outcome_valid),
    .outcome_o           (outcome),
`ifdef FORMAL
    .next_q              (dut_next),
    .ctx_bound_q         (dut_bound),
    .order_q             (dut_order),
    .order_rd_q          (dut_order_rd),
    .order_wr_q          (dut_order_wr),
    .order_count_q       (dut_order_count),
    .merge_q             (dut_merge),
    .merge_rd_q          (dut_merge_rd),
    .merge_wr_q          (dut_merge_wr),
    .merge_count_q       (dut_merge_count),
`endif
    .outcome_ready_i     (outcome_ready_i)
  );

  // Read the ownership, order FIFO and merge buffers inside the unit, for the lemmas
`ifndef FORMAL
  assign dut_next        = u_dut.next_q;
  assign dut_bound       = u_dut.ctx_bound_q;
  assign dut_order       = u_dut.order_q;
  assign dut_order_rd    = u_dut.order_rd_q;
  assign dut_order_wr    = u_dut.order_wr_q;
  assign dut_order_count = u_dut.order_count_q;
  assign dut_merge       = u_dut.merge_q;
  assign dut_merge_rd    = u_dut.merge_rd_q;
  assign dut_merge_wr    = u_dut.merge_wr_q;
  assign dut_merge_count = u_dut.merge_count_q;
`endif

  // Abstract cores: start on a held context, finish at any time, release with the handshake.
  // The outcome carries the marks of its trial and the index of its core.
  logic [DEC_CORES-1:0] core_busy_q;
  logic [DEC_CORES-1:0] core_done_q;
  logic [DEC_CORES-1:0] core_first_q;
  logic [DEC_CORES-1:0] core_second_q;
  logic [DEC_CORES-1:0] start;
  logic [DEC_CORES-1:0] handshake;

  assign start        = core_ctx_valid & ~core_busy_q & ~core_done_q;
  assign handshake    = core_done_q & core_outcome_ready;
  assign core_release = handshake;
  assign core_outcome_valid = core_done_q;

  always_comb begin
    for (int c = 0; c < DEC_CORES; c++) begin
      core_outcome[c] = '0;
      core_outcome[c].cand_idx[0] = core_first_q[c];
      core_outcome[c].cand_idx[1] = core_second_q[c];
      core_outcome[c].cand_idx[2] = (c != 0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_busy_q   <= '0;
      core_done_q   <= '0;
      core_first_q  <= '0;
      core_second_q <= '0;
    end else begin
      for (int c = 0; c < DEC_CORES; c++) begin
        if (start[c]) begin
          core_busy_q[c]   <= !core_done_i[c];
          core_done_q[c]   <= core_done_i[c];
          core_first_q[c]  <= core_ctx_info[c].trial.cand_idx[0];
          core_second_q[c] <= core_ctx_info[c].trial.cand_idx[1];
        end else if (core_busy_q[c] && core_done_i[c]) begin
          core_busy_q[c] <= 1'b0;
          core_done_q[c] <= 1'b1;
        end else if (handshake[c]) begin
          core_done_q[c] <= 1'b0;
        end
      end
    end
  end

  // Follow the trials from dispatch to the merged output
  ctx_idx_t                        dispatch_ptr_q;
  logic     [NUM_CONTEXTS-1:0]     bound_q;
  logic                            first_picked_q;
  logic                            second_picked_q;
  logic                            first_dispatched_q;
  logic                            first_handed_q;
  logic                            first_out_q;
  logic                            second_out_q;
  logic     [   DEC_CORES-1:0]     core_older_q;
  count_t   [   DEC_CORES-1:0]     held_q;
  logic                            out_fire;
  logic                            out_first;
  logic                            out_second;
  logic                            start_any;
  logic                            start_first;
  ctx_idx_t                        start_idx;
  logic                            start_one_core;
  logic                            handed_first;
  logic                            handed_second;
  logic                            older_held;
  logic     [NUM_CONTEXTS-1:0]     expected_release;
  logic                            pair_exclusive;
  logic                            copy_matches;

  // Choose the first trial once, and the second once at a later fill
  assign pick_first  = pick_first_i && fill && !first_picked_q;
  assign pick_second = pick_second_i && fill && first_picked_q && !second_picked_q;
  assign out_fire    = outcome_valid && outcome_ready_i;
  assign out_first   = outcome.cand_idx[0];
  assign out_second  = outcome.cand_idx[1];

  always_comb begin
    start_any        = 1'b0;
    start_first      = 1'b0;
    start_idx        = '0;
    start_one_core   = 1'b0;
    handed_first     = 1'b0;
    handed_second    = 1'b0;
    older_held       = 1'b0;
    expected_release = '0;
    pair_exclusive   = 1'b1;
    copy_matches     = 1'b1;
    for (int c = 0; c < DEC_CORES; c++) begin
      if (core_ctx_valid[c] && core_ctx_info[c] != ctx_info[core_ctx_idx[c]]) begin
        copy_matches = 1'b0;
      end
      if (start[c]) begin
        start_any      = 1'b1;
        start_first    = (c == 0);
        start_idx      = core_ctx_idx[c];
        start_one_core = core_ctx_info[c].trial.one_core;
      end
      if (handshake[c]) begin
        expected_release[core_ctx_idx[c]] = 1'b1;
        if (core_first_q[c]) begin
          handed_first = 1'b1;
        end
        if (core_second_q[c]) begin
          handed_second = 1'b1;
        end
      end
      if ((core_busy_q[c] || core_done_q[c]) && core_older_q[c]) begin
        older_held = 1'b1;
      end
      for (int d = c + 1; d < DEC_CORES; d++) begin
        if (core_ctx_valid[c] && core_ctx_valid[d] && core_ctx_idx[c] == core_ctx_idx[d]) begin
          pair_exclusive = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_ptr_q     <= '0;
      bound_q            <= '0;
      first_picked_q     <= 1'b0;
      second_picked_q    <= 1'b0;
      first_dispatched_q <= 1'b0;
      first_handed_q     <= 1'b0;
      first_out_q        <= 1'b0;
      second_out_q       <= 1'b0;
      core_older_q       <= '0;
      held_q             <= '0;
    end else begin
      bound_q <= bound_q & ~ctx_release;
      if (start_any) begin
        dispatch_ptr_q     <= dispatch_ptr_q + 1'b1;
        bound_q[start_idx] <= 1'b1;
      end
      if (pick_first) begin
        first_picked_q <= 1'b1;
      end
      if (pick_second) begin
        second_picked_q <= 1'b1;
      end
      for (int c = 0; c < DEC_CORES; c++) begin
        // Note whether each core holds a trial dispatched before the first chosen one
        if (start[c]) begin
          core_older_q[c] <= !first_dispatched_q && !core_ctx_info[c].trial.cand_idx[0];
          if (core_ctx_info[c].trial.cand_idx[0]) begin
            first_dispatched_q <= 1'b1;
          end
        end
        held_q[c] <= held_q[c] + count_t'(handshake[c])
                     - count_t'(out_fire && outcome.cand_idx[2] == (c != 0));
      end
      if (handed_first) begin
        first_handed_q <= 1'b1;
      end
      if (out_fire && out_first) begin
        first_out_q <= 1'b1;
      end
      if (out_fire && out_second) begin
        second_out_q <= 1'b1;
      end
    end
  end

  // Count the cycles that the oldest full context waits with an allowed core free, and that
  // the first chosen trial waits, handed over with no older trial left in a core, while the
  // output register is empty
  logic [1:0] dispatch_wait_q;
  logic [1:0] merge_wait_q;
  logic       core_free_allowed;

  always_comb begin
    core_free_allowed = 1'b0;
    for (int c = 0; c < DEC_CORES; c++) begin
      if (!core_ctx_valid[c] && !core_busy_q[c] && !core_done_q[c]
          && (c == 0 || !one_core_q[dispatch_ptr_q])) begin
        core_free_allowed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_wait_q <= '0;
      merge_wait_q    <= '0;
    end else begin
      dispatch_wait_q <= (full_q[dispatch_ptr_q] && !bound_q[dispatch_ptr_q] && core_free_allowed
                          && !start_any && dispatch_wait_q != '1) ? dispatch_wait_q + 1'b1 : '0;
      merge_wait_q    <= (first_handed_q && !first_out_q && !older_held && !outcome_valid
                          && merge_wait_q != '1) ? merge_wait_q + 1'b1 : '0;
    end
  end

  // Place every trial in flight on one line of output order: the output register first, then
  // the order FIFO, each entry standing for the oldest trial of its core not yet placed, then
  // the contexts not yet dispatched, oldest first
  typedef logic [4:0] rank_t;

  localparam rank_t POOL_RANK = rank_t'(ORDER_DEPTH + 1);

  logic  [ORDER_DEPTH-1:0] pos_valid;
  logic  [ORDER_DEPTH-1:0] pos_first;
  logic  [ORDER_DEPTH-1:0] pos_second;
  logic  [ORDER_DEPTH-1:0] pos_owner;
  logic  [  DEC_CORES-1:0] core_placed;
  rank_t [  DEC_CORES-1:0] core_rank;
  logic  [NUM_CONTEXTS-1:0] waiting;
  int unsigned             waiting_count;
  int unsigned             first_count;
  int unsigned             second_count;
  rank_t                   first_rank;
  rank_t                   second_rank;
  logic                    first_in_pool;
  logic                    first_in_core;
  logic                    entries_owned;
  logic                    pool_in_order;

  logic [DEC_CORES-1:0][3:0] seen;
  logic [DEC_CORES-1:0][3:0] seen_end;

  always_comb begin
    seen = '0;
    for (int c = 0; c < DEC_CORES; c++) begin
      core_placed[c] = 1'b0;
      core_rank[c] = '0;
    end
    first_count   = 0;
    second_count  = 0;
    first_rank    = '0;
    second_rank   = '0;
    first_in_pool = 1'b0;
    first_in_core = 1'b0;
    entries_owned = 1'b1;
    if (outcome_valid && out_first) begin
      first_count++;
    end
    if (outcome_valid && out_second) begin
      second_count++;
    end
    for (int k = 0; k < ORDER_DEPTH; k++) begin
      pos_valid[k]  = (k < int'(dut_order_count));
      pos_first[k]  = 1'b0;
      pos_second[k] = 1'b0;
      pos_owner[k]  = 1'b1;
      for (int c = 0; c < DEC_CORES; c++) begin
        if (pos_valid[k] && int'(dut_order[(int'(dut_order_rd) + k) % ORDER_DEPTH]) == c) begin
          if (seen[c] < 4'(dut_merge_count[c])) begin
            for (int m = 0; m < MERGE_DEPTH; m++) begin
              if ((int'(dut_merge_rd[c]) + int'(seen[c])) % MERGE_DEPTH == m) begin
                pos_first[k]  = dut_merge[c][m].cand_idx[0];
                pos_second[k] = dut_merge[c][m].cand_idx[1];
                pos_owner[k]  = (dut_merge[c][m].cand_idx[2] == (c != 0));
              end
            end
          end else begin
            // A core holds the marks of its context, which it copies in the cycle after
            pos_first[k]  = first_q[core_ctx_idx[c]];
            pos_second[k] = second_q[core_ctx_idx[c]];
            core_placed[c] = 1'b1;
            core_rank[c] = rank_t'(k + 1);
            if (first_q[core_ctx_idx[c]]) begin
              first_in_core = 1'b1;
            end
          end
          seen[c] = seen[c] + 1'b1;
        end
      end
      if (pos_valid[k]) begin
        if (pos_first[k]) begin
          first_count++;
          first_rank = rank_t'(k + 1);
        end
        if (pos_second[k]) begin
          second_count++;
          second_rank = rank_t'(k + 1);
        end
        if (!pos_owner[k]) begin
          entries_owned = 1'b0;
        end
      end
    end
    seen_end = seen;

    // Contexts not yet dispatched follow the order FIFO in fill order from the dispatch pointer
    waiting = full_q & ~dut_bound;
    waiting_count = 0;
    pool_in_order = 1'b1;
    for (int i = 0; i < NUM_CONTEXTS; i++) begin
      if (waiting[i]) begin
        waiting_count++;
      end
    end
    for (int d = 0; d < NUM_CONTEXTS; d++) begin
      if (waiting[dut_next+ctx_idx_t'(d)] != (d < waiting_count)) begin
        pool_in_order = 1'b0;
      end
      if (waiting[dut_next+ctx_idx_t'(d)] && first_q[dut_next+ctx_idx_t'(d)]) begin
        first_count++;
        first_rank = POOL_RANK + rank_t'(d);
        first_in_pool = 1'b1;
      end
      if (waiting[dut_next+ctx_idx_t'(d)] && second_q[dut_next+ctx_idx_t'(d)]) begin
        second_count++;
        second_rank = POOL_RANK + rank_t'(d);
      end
    end
  end

  // Lemmas: pointers and counts, ownership, the mirror of the harness, and the marks
  logic lemma_pointers;
  logic lemma_counts;
  logic lemma_cores;
  logic lemma_pool;
  logic lemma_marks;
  logic lemma_waits;

  always_comb begin
    lemma_pointers = (int'(dut_order_wr) == (int'(dut_order_rd) + int'(dut_order_count)) % ORDER_DEPTH)
                     && int'(dut_order_count) <= ORDER_DEPTH && int'(dut_order_rd) < ORDER_DEPTH;
    lemma_counts = entries_owned;
    lemma_cores = pair_exclusive && (start & (start - 1'b1)) == '0;
    for (int k = 0; k < ORDER_DEPTH; k++) begin
      if (pos_valid[k] && int'(dut_order[(int'(dut_order_rd) + k) % ORDER_DEPTH]) >= DEC_CORES) begin
        lemma_pointers = 1'b0;
      end
    end
    for (int c = 0; c < DEC_CORES; c++) begin
      if (int'(dut_merge_wr[c]) != (int'(dut_merge_rd[c]) + int'(dut_merge_count[c])) % MERGE_DEPTH
          || int'(dut_merge_count[c]) > MERGE_DEPTH || int'(dut_merge_rd[c]) >= MERGE_DEPTH) begin
        lemma_pointers = 1'b0;
      end
      if (int'(seen_end[c]) != int'(dut_merge_count[c]) + int'(core_ctx_valid[c])
          || core_placed[c] != core_ctx_valid[c]
          || int'(held_q[c]) != int'(dut_merge_count[c])
                                + int'(outcome_valid && outcome.cand_idx[2] == (c != 0))) begin
        lemma_counts = 1'b0;
      end
      if ((core_busy_q[c] || core_done_q[c])
          && !(core_ctx_valid[c] && full_q[core_ctx_idx[c]] && dut_bound[core_ctx_idx[c]]
               && core_first_q[c] == first_q[core_ctx_idx[c]]
               && core_second_q[c] == second_q[core_ctx_idx[c]]
               && (!first_picked_q || first_out_q || core_first_q[c]
                   || core_older_q[c] == (core_rank[c] < first_rank))
               && (first_picked_q || core_older_q[c]))) begin
        lemma_cores = 1'b0;
      end
      if (core_ctx_valid[c] && !(full_q[core_ctx_idx[c]] && dut_bound[core_ctx_idx[c]])) begin
        lemma_cores = 1'b0;
      end
      if (core_busy_q[c] && core_done_q[c]) begin
        lemma_cores = 1'b0;
      end
    end
    lemma_pool = pool_in_order && (dut_bound & ~full_q) == '0
                 && fill_ptr_q == dut_next + ctx_idx_t'(waiting_count)
                 && dut_next == dispatch_ptr_q + ctx_idx_t'(start_any)
                 && dut_bound == (bound_q | (start_any ? (NUM_CONTEXTS'(1) << start_idx) : '0));
    lemma_marks = first_count == ((first_picked_q && !first_out_q) ? 1 : 0)
                  && second_count == ((second_picked_q && !second_out_q) ? 1 : 0)
                  && (first_picked_q || !second_picked_q)
                  && (!second_out_q || first_out_q)
                  && (first_out_q || second_out_q || !second_picked_q || first_rank < second_rank)
                  && (!first_picked_q || first_out_q
                      || first_handed_q == (!first_in_pool && !first_in_core))
                  && (!first_picked_q || first_out_q
                      || (first_dispatched_q || (start_any && first_q[start_idx])) == !first_in_pool)
                  && (first_picked_q || (!first_dispatched_q && !first_handed_q && !first_out_q))
                  && (second_picked_q || !second_out_q)
                  && (!first_out_q || (first_dispatched_q && first_handed_q));
    lemma_waits = (merge_wait_q == '0 || outcome_valid) && (dispatch_wait_q == '0 || start_any);
  end

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end
`endif

  // The dispatch takes no outcome in the first cycle after reset release
  logic reset_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  // Assertions
  // verible-verilog-format: off
  if (GROUP == 0 || GROUP == 1) begin : g_dispatch
    plw_formal_dispatch_issue_order :
    assert property (@(posedge clk_i) !rst_ni || !start_any
      || (start_idx == dispatch_ptr_q && full_q[start_idx] && !bound_q[start_idx]));

    plw_formal_dispatch_one_start :
    assert property (@(posedge clk_i) !rst_ni || (start & (start - 1'b1)) == '0);

    plw_formal_dispatch_one_core :
    assert property (@(posedge clk_i) !rst_ni || !start_any || start_first || !start_one_core);

    plw_formal_dispatch_exclusive :
    assert property (@(posedge clk_i) !rst_ni || pair_exclusive);

    plw_formal_dispatch_release :
    assert property (@(posedge clk_i) !rst_ni || ctx_release == expected_release);

    plw_formal_dispatch_progress :
    assert property (@(posedge clk_i) !rst_ni || dispatch_wait_q <= 2'd1);

    plw_formal_dispatch_context_copy :
    assert property (@(posedge clk_i) !rst_ni || copy_matches);
  end

  if (GROUP == 0 || GROUP == 2) begin : g_once
    plw_formal_merge_once :
    assert property (@(posedge clk_i) !rst_ni || !out_fire || !out_first
      || (first_picked_q && first_handed_q && !first_out_q));

  end

  if (GROUP == 0 || GROUP == 2) begin : g_order
    plw_formal_merge_order :
    assert property (@(posedge clk_i) !rst_ni || !out_fire || !out_second
      || (second_picked_q && first_out_q && !second_out_q));

  end

  if (GROUP == 0 || GROUP == 2) begin : g_progress
    plw_formal_merge_progress :
    assert property (@(posedge clk_i) !rst_ni || merge_wait_q <= 2'd1);
  end

  if (GROUP == 0 || GROUP == 2) begin : g_lemma
    plw_formal_lemma_pointers :
    assert property (@(posedge clk_i) !rst_ni || lemma_pointers);

    plw_formal_lemma_counts :
    assert property (@(posedge clk_i) !rst_ni || lemma_counts);

    plw_formal_lemma_cores :
    assert property (@(posedge clk_i) !rst_ni || lemma_cores);

    plw_formal_lemma_pool :
    assert property (@(posedge clk_i) !rst_ni || lemma_pool);

    plw_formal_lemma_marks :
    assert property (@(posedge clk_i) !rst_ni || lemma_marks);

    plw_formal_lemma_waits :
    assert property (@(posedge clk_i) !rst_ni || lemma_waits);
  end

  if (GROUP == 0 || GROUP == 2) begin : g_buffer
    for (genvar c = 0; c < DEC_CORES; c++) begin : g_core
      plw_formal_merge_no_stall :
      assert property (@(posedge clk_i) !rst_ni || !reset_done_q || held_q[c] >= count_t'(MERGE_DEPTH)
                       || core_outcome_ready[c]);
    end
  end

  // Reach the second chosen trial handed over before the first, and both cores held by their
  // full buffers
  plw_formal_merge_cover_overtake :
  cover property (@(posedge clk_i) rst_ni && handed_second && !first_handed_q);

  plw_formal_merge_cover_full :
  cover property (@(posedge clk_i) rst_ni && core_outcome_valid == '1 && core_outcome_ready == '0);
  // verible-verilog-format: on

endmodule
