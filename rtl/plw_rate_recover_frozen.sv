// Frozen set construction

module plw_rate_recover_frozen
  import plw_pkg::*;
  import plw_polar_tables_pkg::*;
  import plw_rate_recover_pkg::*;
(
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic                                       start_i,
  input  ctx_idx_t                                   context_i,
  // Only the fields this engine needs are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  plw_rr_code_t                               code_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                       busy_o,
  output logic                                       done_o,
  output logic         [NUM_CONTEXTS-1:0][N_MAX-1:0] frozen_o
);

  localparam int unsigned LANES = LLRS_PER_BEAT;
  localparam int unsigned LANE_WIDTH = $clog2(LANES);
  localparam int unsigned GROUPS = N_MAX / LANES;
  localparam int unsigned GROUP_WIDTH = $clog2(GROUPS);
  localparam int unsigned COUNT_WIDTH = LANE_WIDTH + 1;
  localparam int unsigned BLOCKS = SUBBLOCK_BLOCKS;

  typedef enum logic [1:0] {
    FROZEN_IDLE,
    FROZEN_SEARCH,
    FROZEN_MARK
  } frozen_state_e;

  frozen_state_e state_q;
  logic [3:0] n_log2_q;
  position_t low_threshold_q;
  ctx_idx_t context_q;
  logic [GROUP_WIDTH-1:0] issue_q;
  logic issue_done_q;

  // Pre-frozen codeword blocks of the trial, from buffer blocks below the threshold
  logic [BLOCK_WIDTH-1:0] threshold_block;
  logic [BLOCKS-1:0] buffer_below;
  logic [BLOCKS-1:0] buffer_equal;
  logic [BLOCKS-1:0] block_below;
  logic [BLOCKS-1:0] block_equal;
  logic [BLOCKS-1:0] block_frozen_q;
  logic [BLOCKS-1:0] block_partial_q;
  logic [LANE_WIDTH-1:0] partial_lane_q;
  logic partial_upper_q;

  assign threshold_block = code_i.block_threshold[POSITION_WIDTH-1-:BLOCK_WIDTH];
  assign buffer_below = ~({BLOCKS{1'b1}} << threshold_block);
  assign buffer_equal = BLOCKS'(1'b1) << threshold_block;

  for (genvar block = 0; block < BLOCKS; block++) begin : gen_block
    assign block_below[block] = buffer_below[SUBBLOCK_INVERSE[block]];
    assign block_equal[block] = buffer_equal[SUBBLOCK_INVERSE[block]];
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      n_log2_q <= code_i.n_log2;
      low_threshold_q <= code_i.low_threshold;
      context_q <= context_i;
      partial_lane_q <= code_i.block_threshold[LANE_WIDTH-1:0];
      partial_upper_q <= code_i.mode == MODE_SHORTENING;
      unique case (code_i.mode)
        MODE_PUNCTURING: begin
          block_frozen_q  <= block_below;
          block_partial_q <= block_equal;
        end
        MODE_SHORTENING: begin
          block_frozen_q  <= ~(block_below | block_equal);
          block_partial_q <= block_equal;
        end
        default: begin
          block_frozen_q  <= '0;
          block_partial_q <= '0;
        end
      endcase
    end
  end

  // Position below N and not pre-frozen, thresholds in the 512-position frame
  function automatic logic eligible(position_t position);
    position_t aligned;
    logic [BLOCK_WIDTH-1:0] block;
    logic [LANE_WIDTH-1:0] lane;
    logic partial_frozen;

    aligned = position << (4'(N_MAX_LOG2) - n_log2_q);
    block = aligned[POSITION_WIDTH-1-:BLOCK_WIDTH];
    lane = aligned[LANE_WIDTH-1:0];
    partial_frozen = block_partial_q[block] && ((lane < partial_lane_q) != partial_upper_q);
    return ((position >> n_log2_q) == '0) && !block_frozen_q[block] && !partial_frozen
        && (position >= low_threshold_q);
  endfunction

  // Search: walk from the most reliable position down to the K-th eligible one
  logic search_issue;
  logic search_end;
  logic [LANES-1:0][POSITION_WIDTH-1:0] sequence_row;

  assign search_issue = (state_q == FROZEN_SEARCH) && !issue_done_q && !search_end;

  plw_rate_recover_rom_reliability u_sequence (
    .clk_i        (clk_i),
    .read_enable_i(search_issue),
    .read_addr_i  (~issue_q),
    .read_data_o  (sequence_row)
  );

  logic s1_valid_q;
  logic s1_last_q;
  logic [GROUP_WIDTH-1:0] s1_group_q;

  always_ff @(posedge clk_i) begin
    if (search_issue) begin
      s1_group_q <= issue_q;
      s1_last_q  <= issue_q == GROUP_WIDTH'(GROUPS - 1);
    end
  end

  // Lane 0 carries the most reliable position of the row
  logic s2_valid_q;
  logic s2_last_q;
  logic [GROUP_WIDTH-1:0] s2_group_q;
  logic [LANES-1:0] s2_eligible_q;

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_group_q <= s1_group_q;
      s2_last_q  <= s1_last_q;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        s2_eligible_q[lane] <= eligible(sequence_row[LANES-1-lane]);
      end
    end
  end

  // Running count of eligible positions within the group
  logic [LANES-1:0][COUNT_WIDTH-1:0] s2_prefix;

  always_comb begin
    logic [COUNT_WIDTH-1:0] count;
    count = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      count = count + COUNT_WIDTH'(s2_eligible_q[lane]);
      s2_prefix[lane] = count;
    end
  end

  logic s3_valid_q;
  logic s3_last_q;
  logic [GROUP_WIDTH-1:0] s3_group_q;
  logic [LANES-1:0] s3_eligible_q;
  logic [LANES-1:0][COUNT_WIDTH-1:0] s3_prefix_q;

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_group_q <= s2_group_q;
      s3_last_q <= s2_last_q;
      s3_eligible_q <= s2_eligible_q;
      s3_prefix_q <= s2_prefix;
    end
  end

  // Find the K-th eligible position, its rank is the threshold
  logic [K_WIDTH-1:0] remaining_q;
  logic found_q;
  position_t threshold_q;
  logic hit;
  position_t hit_rank;

  always_comb begin
    hit = 1'b0;
    hit_rank = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (s3_eligible_q[lane] && K_WIDTH'(s3_prefix_q[lane]) == remaining_q) begin
        hit = 1'b1;
        hit_rank = {~s3_group_q, ~LANE_WIDTH'(lane)};
      end
    end
  end

  assign search_end = found_q || (s3_valid_q && (hit || s3_last_q));

  // Mark: one 16-position row of the mask per cycle
  logic mark_issue;
  logic m1_valid_q;
  logic m1_last_q;
  logic [GROUP_WIDTH-1:0] m1_row_q;
  logic [LANES-1:0] m1_eligible_q;
  logic [LANES-1:0][POSITION_WIDTH-1:0] rank_row;

  assign mark_issue = (state_q == FROZEN_MARK) && !issue_done_q;

  plw_rate_recover_rom_rank u_rank (
    .clk_i        (clk_i),
    .read_enable_i(mark_issue),
    .read_addr_i  (issue_q),
    .read_data_o  (rank_row)
  );

  always_ff @(posedge clk_i) begin
    if (mark_issue) begin
      m1_row_q  <= issue_q;
      m1_last_q <= issue_q == GROUP_WIDTH'(GROUPS - 1);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        m1_eligible_q[lane] <= eligible({issue_q, LANE_WIDTH'(lane)});
      end
    end
  end

  logic [LANES-1:0] row_frozen;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      row_frozen[lane] = !(m1_eligible_q[lane] && (rank_row[lane] >= threshold_q));
    end
  end

  // Mask rows of every context
  logic [NUM_CONTEXTS-1:0][GROUPS-1:0][LANES-1:0] frozen_q;

  for (genvar slot = 0; slot < NUM_CONTEXTS; slot++) begin : gen_slot
    for (genvar row = 0; row < GROUPS; row++) begin : gen_row
      always_ff @(posedge clk_i) begin
        if (m1_valid_q && context_q == ctx_idx_t'(slot) && m1_row_q == GROUP_WIDTH'(row)) begin
          frozen_q[slot][row] <= row_frozen;
        end
      end
    end
  end

  assign frozen_o = frozen_q;

  // Control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FROZEN_IDLE;
      issue_q <= '0;
      issue_done_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      m1_valid_q <= 1'b0;
      remaining_q <= '0;
      found_q <= 1'b0;
      threshold_q <= '0;
    end else begin
      s1_valid_q <= search_issue;
      s2_valid_q <= s1_valid_q && !search_end;
      s3_valid_q <= s2_valid_q && !search_end;
      m1_valid_q <= mark_issue;

      case (state_q)
        FROZEN_IDLE: begin
          if (start_i) begin
            state_q <= FROZEN_SEARCH;
            issue_q <= '0;
            issue_done_q <= 1'b0;
            remaining_q <= code_i.k;
            found_q <= 1'b0;
            threshold_q <= '0;
          end
        end
        FROZEN_SEARCH: begin
          if (search_issue) begin
            issue_q <= issue_q + GROUP_WIDTH'(1'b1);
            issue_done_q <= issue_q == GROUP_WIDTH'(GROUPS - 1);
          end
          if (s3_valid_q && !found_q) begin
            remaining_q <= remaining_q - K_WIDTH'(s3_prefix_q[LANES-1]);
            if (hit) begin
              found_q <= 1'b1;
              threshold_q <= hit_rank;
            end
          end
          if (search_end && !s1_valid_q && !s2_valid_q && !s3_valid_q) begin
            state_q <= FROZEN_MARK;
            issue_q <= '0;
            issue_done_q <= 1'b0;
          end
        end
        FROZEN_MARK: begin
          if (mark_issue) begin
            issue_q <= issue_q + GROUP_WIDTH'(1'b1);
            issue_done_q <= issue_q == GROUP_WIDTH'(GROUPS - 1);
          end
          if (m1_valid_q && m1_last_q) begin
            state_q <= FROZEN_IDLE;
          end
        end
        default: begin
          state_q <= FROZEN_IDLE;
        end
      endcase
    end
  end

  assign done_o = m1_valid_q && m1_last_q;
  assign busy_o = state_q != FROZEN_IDLE;

  // Assertions
  plw_rate_recover_frozen_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == FROZEN_IDLE);
  plw_rate_recover_frozen_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == FROZEN_SEARCH ##1 state_q == FROZEN_MARK |-> found_q);
  // Idle in reset, past the power-up edge
  plw_rate_recover_frozen_idle_in_reset :
  assert property (@(posedge clk_i) ##1 !rst_ni |-> !busy_o && !done_o);

endmodule
