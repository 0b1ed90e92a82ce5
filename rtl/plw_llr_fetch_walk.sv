// LLR fetch run walk and read issue

module plw_llr_fetch_walk
  import plw_pkg::*;
#(
  parameter type llr_req_t = plw_llr_req_t,
  parameter int unsigned LLR_READ_LATENCY = 2,
  parameter int unsigned SKID_DEPTH = 8,
  localparam int unsigned MAX_PRBS = 6 * MAX_GROUPS,
  localparam int unsigned SKID_COUNT_WIDTH = $clog2(SKID_DEPTH + 1)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        map_valid_i,
  input  logic                        map_release_i,
  input  occ_tag_t                    map_tag_i,
  input  logic [1:0]                  map_duration_i,
  input  llr_addr_t                   map_base_i,
  input  llr_addr_t                   map_stride_i,
  input  logic [MAX_PRBS-1:0]         map_prbs_i,
  output logic                        map_ready_o,
  output llr_req_t                    llr_req_o,
  input  logic [SKID_COUNT_WIDTH-1:0] skid_count_i,
  output logic                        return_valid_o,
  output logic [3:0]                  return_first_o,
  output logic [3:0]                  return_final_o,
  output logic                        return_last_o,
  output logic                        release_valid_o,
  output occ_tag_t                    release_tag_o
);

  localparam int unsigned PRB_WIDTH = $clog2(MAX_PRBS);
  localparam int unsigned RUN_DEPTH = 4;
  localparam int unsigned RUN_PTR_WIDTH = $clog2(RUN_DEPTH);
  localparam int unsigned INFLIGHT_WIDTH = $clog2(LLR_READ_LATENCY + 2);
  localparam int unsigned CREDIT_WIDTH = SKID_COUNT_WIDTH + INFLIGHT_WIDTH;
  localparam logic [3:0] LANE_LAST = 4'(LLRS_PER_BEAT - 1);

  typedef logic [PRB_WIDTH-1:0] prb_t;

  // One PRB run of a row, or a release marker
  typedef struct packed {
    logic release_only;
    occ_tag_t occ_tag;
    llr_addr_t row_base;
    llr_addr_t first_beat;
    llr_addr_t final_beat;
    logic [3:0] first_lane;
    logic [3:0] final_lane;
    logic trial_last;
  } run_t;

  // Read on its way through the buffer
  typedef struct packed {
    logic valid;
    logic [3:0] first_lane;
    logic [3:0] final_lane;
    logic last;
  } read_meta_t;

  // Walk state
  logic reset_done_q;
  logic walk_active_q;
  logic walk_release_q;
  occ_tag_t walk_tag_q;
  logic [MAX_PRBS-1:0] prbs_q;
  logic [MAX_PRBS-1:0] starts_q;
  logic [MAX_PRBS-1:0] ends_q;
  logic [1:0] row_q;
  logic [1:0] final_row_q;
  llr_addr_t row_base_q;
  llr_addr_t row_stride_q;

  logic [MAX_PRBS-1:0] map_starts;
  logic [MAX_PRBS-1:0] map_ends;
  logic [MAX_PRBS-1:0] prbs_starts;
  logic [MAX_PRBS-1:0] prbs_ends;
  logic [MAX_PRBS-1:0] starts_prefix;
  logic [MAX_PRBS-1:0] ends_prefix;
  logic [MAX_PRBS-1:0] starts_rest;
  logic [MAX_PRBS-1:0] ends_rest;
  logic [MAX_PRBS-1:0] start_one_hot;
  logic [MAX_PRBS-1:0] end_one_hot;
  prb_t run_start;
  prb_t run_end;
  logic row_done;
  logic walk_step;
  run_t walk_run;

  // Run queue
  run_t run_mem_q[RUN_DEPTH];
  logic [RUN_PTR_WIDTH:0] run_write_q;
  logic [RUN_PTR_WIDTH:0] run_read_q;
  logic run_full;
  logic run_empty;
  logic run_push;
  logic run_pop;
  run_t run_head;

  // Issue state
  logic current_valid_q;
  run_t current_q;
  llr_addr_t beat_q;
  logic first_q;
  logic [INFLIGHT_WIDTH-1:0] inflight_q;
  logic credit_ok;
  logic issue;
  logic run_finish;
  logic release_now;
  logic advance;
  read_meta_t issue_meta;
  read_meta_t meta_q[LLR_READ_LATENCY+1];
  logic req_en_q;
  llr_addr_t req_addr_q;

  // Edges of the PRB runs
  function automatic logic [MAX_PRBS-1:0] run_starts(logic [MAX_PRBS-1:0] prbs);
    return prbs & ~(prbs << 1);
  endfunction

  function automatic logic [MAX_PRBS-1:0] run_ends(logic [MAX_PRBS-1:0] prbs);
    return prbs & ~(prbs >> 1);
  endfunction

  // OR of every bit at or below each position
  function automatic logic [MAX_PRBS-1:0] prefix_or(logic [MAX_PRBS-1:0] bits);
    logic [MAX_PRBS-1:0] result;
    result = bits;
    for (int unsigned span = 1; span < MAX_PRBS; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  // Index of a one-hot vector
  function automatic prb_t encode(logic [MAX_PRBS-1:0] one_hot);
    prb_t index;
    index = '0;
    for (int unsigned p = 0; p < MAX_PRBS; p++) begin
      if (one_hot[p]) begin
        index = index | prb_t'(p);
      end
    end
    return index;
  endfunction

  assign map_starts = run_starts(map_prbs_i);
  assign map_ends = run_ends(map_prbs_i);
  assign prbs_starts = run_starts(prbs_q);
  assign prbs_ends = run_ends(prbs_q);

  // Take the lowest run left in the row
  assign starts_prefix = prefix_or(starts_q);
  assign ends_prefix = prefix_or(ends_q);
  assign starts_rest = starts_q & (starts_prefix << 1);
  assign ends_rest = ends_q & (ends_prefix << 1);
  assign start_one_hot = starts_q & ~(starts_prefix << 1);
  assign end_one_hot = ends_q & ~(ends_prefix << 1);
  assign run_start = encode(start_one_hot);
  assign run_end = encode(end_one_hot);
  assign row_done = (starts_rest == '0);

  // Convert PRBs to beats. PRB p starts in beat p + p / 8 at lane 2 (p mod 8)
  // and ends one beat later than that at lane 2 (p mod 8) + 1.
  always_comb begin
    walk_run = '0;
    walk_run.release_only = walk_release_q;
    walk_run.occ_tag = walk_tag_q;
    walk_run.row_base = row_base_q;
    walk_run.first_beat = llr_addr_t'(run_start) + (llr_addr_t'(run_start) >> 3);
    walk_run.final_beat = llr_addr_t'(run_end) + (llr_addr_t'(run_end) >> 3) + llr_addr_t'(1'b1);
    walk_run.first_lane = {run_start[2:0], 1'b0};
    walk_run.final_lane = {run_end[2:0], 1'b1};
    walk_run.trial_last = row_done && (row_q == final_row_q);
  end

  // Rise one edge after reset release, so the map ready needs no reset net in logic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  // Accept a mapped trial when the walk is idle
  assign map_ready_o = reset_done_q && !walk_active_q;
  assign walk_step = walk_active_q && !run_full;
  assign run_push = walk_step;

  // Walk the rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_release_q <= 1'b0;
      walk_tag_q <= '0;
      prbs_q <= '0;
      starts_q <= '0;
      ends_q <= '0;
      row_q <= '0;
      final_row_q <= '0;
      row_base_q <= '0;
      row_stride_q <= '0;
    end else begin
      if (map_valid_i && map_ready_o) begin
        walk_active_q <= 1'b1;
        walk_release_q <= map_release_i;
        walk_tag_q <= map_tag_i;
        prbs_q <= map_prbs_i;
        starts_q <= map_starts;
        ends_q <= map_ends;
        row_q <= '0;
        final_row_q <= map_duration_i - 2'd1;
        row_base_q <= map_base_i;
        row_stride_q <= map_stride_i;
      end else if (walk_step) begin
        if (walk_release_q) begin
          walk_active_q <= 1'b0;
        end else if (!row_done) begin
          starts_q <= starts_rest;
          ends_q <= ends_rest;
        end else if (row_q == final_row_q) begin
          walk_active_q <= 1'b0;
        end else begin
          row_q <= row_q + 2'd1;
          row_base_q <= row_base_q + row_stride_q;
          starts_q <= prbs_starts;
          ends_q <= prbs_ends;
        end
      end
    end
  end

  // Run queue
  assign run_full = (run_write_q[RUN_PTR_WIDTH] != run_read_q[RUN_PTR_WIDTH])
      && (run_write_q[RUN_PTR_WIDTH-1:0] == run_read_q[RUN_PTR_WIDTH-1:0]);
  assign run_empty = (run_write_q == run_read_q);
  assign run_head = run_mem_q[run_read_q[RUN_PTR_WIDTH-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_write_q <= '0;
      run_read_q <= '0;
    end else begin
      if (run_push) begin
        run_write_q <= run_write_q + 1'b1;
      end
      if (run_pop) begin
        run_read_q <= run_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_push) begin
      run_mem_q[run_write_q[RUN_PTR_WIDTH-1:0]] <= walk_run;
    end
  end

  // Issue one beat per cycle while the skid buffer has room for it
  assign credit_ok = (CREDIT_WIDTH'(inflight_q) + CREDIT_WIDTH'(skid_count_i))
      < CREDIT_WIDTH'(SKID_DEPTH);
  assign issue = current_valid_q && !current_q.release_only && credit_ok;
  assign run_finish = (beat_q == current_q.final_beat);

  // Release once every earlier read has returned
  assign release_now = current_valid_q && current_q.release_only && (inflight_q == '0);

  assign advance = !current_valid_q || (issue && run_finish) || release_now;
  assign run_pop = advance && !run_empty;

  always_comb begin
    issue_meta.valid = issue;
    issue_meta.first_lane = first_q ? current_q.first_lane : '0;
    issue_meta.final_lane = run_finish ? current_q.final_lane : LANE_LAST;
    issue_meta.last = run_finish && current_q.trial_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_q <= '0;
      beat_q <= '0;
      first_q <= 1'b0;
      req_en_q <= 1'b0;
      req_addr_q <= '0;
      inflight_q <= '0;
      release_valid_o <= 1'b0;
      release_tag_o <= '0;
    end else begin
      if (run_pop) begin
        current_valid_q <= 1'b1;
        current_q <= run_head;
        beat_q <= run_head.first_beat;
        first_q <= 1'b1;
      end else if (advance) begin
        current_valid_q <= 1'b0;
      end else if (issue) begin
        beat_q <= beat_q + llr_addr_t'(1'b1);
        first_q <= 1'b0;
      end

      req_en_q <= issue;
      if (issue) begin
        req_addr_q <= current_q.row_base + beat_q;
      end

      inflight_q <= inflight_q + INFLIGHT_WIDTH'(issue) - INFLIGHT_WIDTH'(return_valid_o);

      release_valid_o <= release_now;
      if (release_now) begin
        release_tag_o <= current_q.occ_tag;
      end
    end
  end

  // Carry each read's lanes alongside the buffer latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k <= LLR_READ_LATENCY; k++) begin
        meta_q[k] <= '0;
      end
    end else begin
      meta_q[0] <= issue_meta;
      for (int unsigned k = 1; k <= LLR_READ_LATENCY; k++) begin
        meta_q[k] <= meta_q[k-1];
      end
    end
  end

  always_comb begin
    llr_req_o = '0;
    llr_req_o.en = req_en_q;
    llr_req_o.addr = req_addr_q;
  end

  assign return_valid_o = meta_q[LLR_READ_LATENCY].valid;
  assign return_first_o = meta_q[LLR_READ_LATENCY].first_lane;
  assign return_final_o = meta_q[LLR_READ_LATENCY].final_lane;
  assign return_last_o = meta_q[LLR_READ_LATENCY].last;

  // Assertions
  plw_fetch_walk_run_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_push |-> !run_full);

  plw_fetch_walk_run_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_pop |-> !run_empty);

  plw_fetch_walk_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(inflight_q) + 32'(skid_count_i) <= SKID_DEPTH);

  plw_fetch_walk_ends_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_step && !walk_release_q |-> start_one_hot != '0 && run_start <= run_end);

  plw_fetch_walk_beat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    current_valid_q && !current_q.release_only
        |-> beat_q >= current_q.first_beat && beat_q <= current_q.final_beat);

  // Match the counter to the reads in the latency pipeline
  plw_fetch_walk_inflight_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(inflight_q) == meta_q.sum() with (32'(item.valid)));

  plw_fetch_walk_release_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_now |-> !req_en_q && !return_valid_o);

  // Idle in reset, past the power-up edge
  plw_fetch_walk_idle_in_reset :
  assert property (@(posedge clk_i)
    ##1 !rst_ni |-> !map_ready_o && !llr_req_o.en && !return_valid_o && !release_valid_o);

endmodule
