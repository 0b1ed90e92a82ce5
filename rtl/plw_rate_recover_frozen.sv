// Frozen set construction

module plw_rate_recover_frozen
  import plw_pkg::*;
  import plw_polar_tables_pkg::*;
  import plw_rate_recover_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          start_i,
  input  logic                          context_i,
  // Only the fields this engine needs are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  plw_rr_code_t                  code_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                          busy_o,
  output logic                          done_o,
  output logic         [1:0][N_MAX-1:0] frozen_o
);

  localparam int unsigned LANES = LLRS_PER_BEAT;
  localparam int unsigned LANE_WIDTH = $clog2(LANES);
  localparam int unsigned GROUPS = N_MAX / LANES;
  localparam int unsigned GROUP_WIDTH = $clog2(GROUPS);
  localparam int unsigned COUNT_WIDTH = LANE_WIDTH + 1;

  typedef enum logic [1:0] {
    FROZEN_IDLE,
    FROZEN_SEARCH,
    FROZEN_MARK
  } frozen_state_e;

  frozen_state_e state_q;
  logic [3:0] n_log2_q;
  plw_rr_mode_e mode_q;
  position_t block_threshold_q;
  position_t low_threshold_q;
  logic context_q;
  logic [GROUP_WIDTH-1:0] issue_q;
  logic issue_done_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      n_log2_q <= code_i.n_log2;
      mode_q <= code_i.mode;
      block_threshold_q <= code_i.block_threshold;
      low_threshold_q <= code_i.low_threshold;
      context_q <= context_i;
    end
  end

  // Search: walk from the most reliable position down to the K-th eligible one
  logic search_issue;
  logic search_end;

  assign search_issue = (state_q == FROZEN_SEARCH) && !issue_done_q && !search_end;

  logic s1_valid_q;
  logic s1_last_q;
  logic [GROUP_WIDTH-1:0] s1_group_q;
  position_t [LANES-1:0] s1_position_q;

  always_ff @(posedge clk_i) begin
    if (search_issue) begin
      s1_group_q <= issue_q;
      s1_last_q  <= issue_q == GROUP_WIDTH'(GROUPS - 1);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        s1_position_q[lane] <= RELIABILITY[{~issue_q, ~LANE_WIDTH'(lane)}];
      end
    end
  end

  logic s2_valid_q;
  logic s2_last_q;
  logic [GROUP_WIDTH-1:0] s2_group_q;
  logic [LANES-1:0] s2_eligible_q;

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_group_q <= s1_group_q;
      s2_last_q  <= s1_last_q;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        s2_eligible_q[lane] <=
          rr_eligible(s1_position_q[lane], n_log2_q, mode_q, block_threshold_q, low_threshold_q);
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
  logic [CTX_ROW_WIDTH-1:0] m1_row_q;
  logic [LANES-1:0] m1_eligible_q;
  position_t [LANES-1:0] m1_rank_q;

  assign mark_issue = (state_q == FROZEN_MARK) && !issue_done_q;

  always_ff @(posedge clk_i) begin
    if (mark_issue) begin
      m1_row_q  <= issue_q;
      m1_last_q <= issue_q == GROUP_WIDTH'(GROUPS - 1);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        m1_rank_q[lane] <= RELIABILITY_RANK[{issue_q, LANE_WIDTH'(lane)}];
        m1_eligible_q[lane] <= rr_eligible(
          {issue_q, LANE_WIDTH'(lane)}, n_log2_q, mode_q, block_threshold_q, low_threshold_q
        );
      end
    end
  end

  logic [1:0][N_MAX-1:0] frozen_q;

  always_ff @(posedge clk_i) begin
    if (m1_valid_q) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        frozen_q[context_q][{
          m1_row_q, LANE_WIDTH'(lane)
        }] <= !(m1_eligible_q[lane] && (m1_rank_q[lane] >= threshold_q));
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

endmodule
