// Decoder path state

module plw_list_dec_paths
  import plw_pkg::*;
  import plw_dec_pkg::*;
#(
  parameter  int unsigned LIST_MAX   = plw_pkg::LIST_SIZE_MAX,
  localparam int unsigned CANDIDATES = 2 * LIST_MAX
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  path_count_t                              list_size_i,
  input  logic                                     init_i,
  // LLR pointers
  input  logic                                     claim_i,
  input  stage_t                                   claim_stage_i,
  output path_t       [  LIST_MAX-1:0][STAGES-1:0] ptr_o,
  // Partial sums for g
  input  stage_t                                   psum_stage_i,
  input  row_t                                     psum_row_i,
  output lane_mask_t  [  LIST_MAX-1:0]             psum_row_o,
  // Current node
  input  plw_dec_op_e                              op_i,
  input  stage_t                                   stage_i,
  input  stage_t                                   up_stage_i,
  input  logic                                     last_i,
  input  bit_idx_t                                 k_start_i,
  input  logic                                     load_i,
  input  sum_t        [  LIST_MAX-1:0]             neg_sum_i,
  input  sum_t        [  LIST_MAX-1:0]             pos_sum_i,
  input  lane_mask_t  [  LIST_MAX-1:0]             hard_i,
  input  logic        [  LIST_MAX-1:0]             parity_i,
  input  lane_t       [  LIST_MAX-1:0][RANKED-1:0] order_i,
  input  mag_t        [  LIST_MAX-1:0][RANKED-1:0] mag_i,
  // Split
  input  logic        [PATH_WIDTH-1:0]             split_index_i,
  output logic        [CANDIDATES-1:0]             cand_valid_o,
  output pm_t         [CANDIDATES-1:0]             cand_metric_o,
  output path_count_t                              keep_o,
  input  logic                                     commit_i,
  input  logic        [  LIST_MAX-1:0]             survivor_valid_i,
  input  cand_t       [  LIST_MAX-1:0]             survivor_i,
  input  pm_t         [  LIST_MAX-1:0]             survivor_metric_i,
  // Node end
  input  logic                                     node_end_i,
  output lane_mask_t  [  LIST_MAX-1:0]             node_bits_o,
  output logic        [   LANE_LOG2:0]             node_bit_count_o,
  // Results
  output path_count_t                              active_o,
  output pm_t         [  LIST_MAX-1:0]             pm_o,
  output info_bits_t  [  LIST_MAX-1:0]             bits_o
);

  localparam int unsigned HALF = N_MAX / 2;
  localparam int unsigned WIDE = PM_WIDTH + 6;

  path_count_t                             active_q;
  pm_t         [ LIST_MAX-1:0]             pm_q;
  path_t       [ LIST_MAX-1:0][STAGES-1:0] ptr_q;
  logic        [PSUM_BITS-1:0]             psum_q    [LIST_MAX];
  info_bits_t  [ LIST_MAX-1:0]             bits_q;
  lane_mask_t  [ LIST_MAX-1:0]             beta_q;
  logic        [ LIST_MAX-1:0]             rep_bit_q;
  lane_mask_t  [ LIST_MAX-1:0]             hard_q;
  lane_t       [ LIST_MAX-1:0][RANKED-1:0] order_q;
  mag_t        [ LIST_MAX-1:0][RANKED-1:0] mag_q;
  sum_t        [ LIST_MAX-1:0]             neg_q;
  sum_t        [ LIST_MAX-1:0]             pos_q;

  function automatic pm_t clip_metric(logic signed [WIDE-1:0] value);
    if (value < 0) begin
      return '0;
    end else if (value > WIDE'(signed'((1 << PM_WIDTH) - 1))) begin
      return '1;
    end
    return pm_t'(value);
  endfunction

  function automatic int unsigned psum_offset(int unsigned stage);
    return (1 << stage) - 1;
  endfunction

  // Node size masks
  lane_mask_t node_lanes;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      node_lanes[i] = (stage_i >= stage_t'(LANE_LOG2)) || (i < (1 << stage_i));
    end
  end

  // Partial sum row for g
  for (genvar p = 0; p < LIST_MAX; p++) begin : g_psum_row
    lane_mask_t [STAGES-1:0] stage_row;

    for (genvar s = 0; s < STAGES; s++) begin : g_stage
      localparam int unsigned OFFSET = (1 << s) - 1;

      if (s > LANE_LOG2) begin : g_rows
        logic [s-LANE_LOG2-1:0] row;

        assign row = (s - LANE_LOG2)'(psum_row_i);
        assign stage_row[s] = psum_q[p][OFFSET+LANES*row+:LANES];
      end else if (s == LANE_LOG2) begin : g_row
        assign stage_row[s] = psum_q[p][OFFSET+:LANES];
      end else begin : g_part
        assign stage_row[s] = lane_mask_t'(psum_q[p][OFFSET+:(1<<s)]);
      end
    end

    assign psum_row_o[p] = stage_row[psum_stage_i];
  end

  // Candidate metrics of the current split
  always_comb begin
    logic signed [WIDE-1:0] base;
    logic signed [WIDE-1:0] extra;
    lane_t                  first;
    for (int p = 0; p < LIST_MAX; p++) begin
      base  = WIDE'(pm_q[p]);
      first = order_q[p][0];
      extra = WIDE'(mag_q[p][split_index_i]);
      if (op_i == OP_SPC) begin
        if (beta_q[p][first] == hard_q[p][first]) begin
          extra = extra + WIDE'(mag_q[p][0]);
        end else begin
          extra = extra - WIDE'(mag_q[p][0]);
        end
      end
      if (op_i == OP_REP) begin
        cand_metric_o[2*p]   = clip_metric(base + WIDE'(neg_q[p]));
        cand_metric_o[2*p+1] = clip_metric(base + WIDE'(pos_q[p]));
      end else begin
        cand_metric_o[2*p]   = pm_q[p];
        cand_metric_o[2*p+1] = clip_metric(base + extra);
      end
      cand_valid_o[2*p]   = path_count_t'(p) < active_q;
      cand_valid_o[2*p+1] = path_count_t'(p) < active_q;
    end
    keep_o = list_size_i;
    if ({active_q, 1'b0} < {1'b0, list_size_i}) begin
      keep_o = path_count_t'({active_q, 1'b0});
    end
  end

  // Decoded bits of the node, u = beta G, at its information positions
  lane_mask_t [LIST_MAX-1:0] transform;

  always_comb begin
    for (int p = 0; p < LIST_MAX; p++) begin
      for (int j = 0; j < LANES; j++) begin
        lane_mask_t upper;
        for (int i = 0; i < LANES; i++) begin
          upper[i] = ((i & j) == j) && beta_q[p][i] && node_lanes[i];
        end
        transform[p][j] = ^upper;
      end
      case (op_i)
        OP_RATE1: node_bits_o[p] = transform[p];
        OP_SPC:   node_bits_o[p] = transform[p] >> 1;
        OP_REP:   node_bits_o[p] = lane_mask_t'(rep_bit_q[p]);
        default:  node_bits_o[p] = '0;
      endcase
    end
    case (op_i)
      OP_RATE1: node_bit_count_o = (LANE_LOG2 + 1)'(1) << stage_i;
      OP_SPC:   node_bit_count_o = ((LANE_LOG2 + 1)'(1) << stage_i) - 1'b1;
      OP_REP:   node_bit_count_o = (LANE_LOG2 + 1)'(1);
      default:  node_bit_count_o = '0;
    endcase
  end

  // Return the node's beta up to the first ancestor that is a left child
  logic [PSUM_BITS-1:0] psum_next[LIST_MAX];

  for (genvar p = 0; p < LIST_MAX; p++) begin : g_return
    logic [HALF-1:0] node_beta [STAGES];
    logic            fill;
    logic            keep_beta;

    assign fill = (op_i == OP_REP) && rep_bit_q[p];
    assign keep_beta = (op_i == OP_RATE1) || (op_i == OP_SPC);

    // Combine with the stored left sibling at every stage above the node
    for (genvar u = 0; u < STAGES; u++) begin : g_stage
      localparam int unsigned SIZE = 1 << u;

      if (u == 0) begin : g_bottom
        always_comb begin
          node_beta[u] = '0;
          node_beta[u][0] = keep_beta ? beta_q[p][0] : fill;
        end
      end else begin : g_upper
        always_comb begin
          node_beta[u] = '0;
          for (int i = 0; i < SIZE; i++) begin
            if (stage_i == stage_t'(u)) begin
              if (keep_beta) begin
                node_beta[u][i] = (i < LANES) && beta_q[p][i%LANES];
              end else begin
                node_beta[u][i] = fill;
              end
            end else if (i < SIZE / 2) begin
              node_beta[u][i] = psum_q[p][psum_offset(u-1)+i] ^ node_beta[u-1][i];
            end else begin
              node_beta[u][i] = node_beta[u-1][i-SIZE/2];
            end
          end
        end
      end
    end

    always_comb begin
      psum_next[p] = psum_q[p];
      for (int u = 0; u < STAGES; u++) begin
        if (up_stage_i == stage_t'(u)) begin
          for (int i = 0; i < (1 << u); i++) begin
            psum_next[p][psum_offset(u)+i] = node_beta[u][i];
          end
        end
      end
    end
  end

  // Decoded-bit positions of the node
  info_bits_t bits_mask;

  always_comb begin
    lane_mask_t count_mask;
    for (int j = 0; j < LANES; j++) begin
      count_mask[j] = (LANE_LOG2 + 1)'(j) < node_bit_count_o;
    end
    bits_mask = info_bits_t'(count_mask) << k_start_i;
  end

  // Control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      pm_q <= '0;
    end else if (init_i) begin
      active_q <= path_count_t'(1);
      pm_q <= '0;
    end else if (load_i) begin
      for (int p = 0; p < LIST_MAX; p++) begin
        if (op_i == OP_RATE0) begin
          pm_q[p] <= clip_metric(WIDE'(pm_q[p]) + WIDE'(neg_sum_i[p]));
        end else if (op_i == OP_SPC && parity_i[p]) begin
          pm_q[p] <= clip_metric(WIDE'(pm_q[p]) + WIDE'(mag_i[p][0]));
        end
      end
    end else if (commit_i) begin
      active_q <= path_count_t'($countones(survivor_valid_i));
      for (int i = 0; i < LIST_MAX; i++) begin
        pm_q[i] <= survivor_metric_i[i];
      end
    end
  end

  // Pointers, partial sums, bits and node state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (init_i) begin
      ptr_q <= '0;
    end else if (claim_i) begin
      for (int p = 0; p < LIST_MAX; p++) begin
        ptr_q[p][claim_stage_i] <= path_t'(p);
      end
    end else if (commit_i) begin
      for (int i = 0; i < LIST_MAX; i++) begin
        ptr_q[i] <= ptr_q[survivor_i[i][CAND_WIDTH-1:1]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_i) begin
      bits_q <= '0;
    end else if (commit_i) begin
      for (int i = 0; i < LIST_MAX; i++) begin
        psum_q[i] <= psum_q[survivor_i[i][CAND_WIDTH-1:1]];
        bits_q[i] <= bits_q[survivor_i[i][CAND_WIDTH-1:1]];
      end
    end else if (node_end_i) begin
      for (int p = 0; p < LIST_MAX; p++) begin
        if (!last_i) begin
          psum_q[p] <= psum_next[p];
        end
        bits_q[p] <= (bits_q[p] & ~bits_mask)
                     | ((info_bits_t'(node_bits_o[p]) << k_start_i) & bits_mask);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int p = 0; p < LIST_MAX; p++) begin
        hard_q[p]  <= hard_i[p];
        order_q[p] <= order_i[p];
        mag_q[p]   <= mag_i[p];
        neg_q[p]   <= neg_sum_i[p];
        pos_q[p]   <= pos_sum_i[p];
        if (op_i == OP_SPC && parity_i[p]) begin
          beta_q[p] <= hard_i[p] ^ (lane_mask_t'(1) << order_i[p][0]);
        end else begin
          beta_q[p] <= hard_i[p];
        end
      end
    end else if (commit_i) begin
      for (int i = 0; i < LIST_MAX; i++) begin
        automatic path_t parent = survivor_i[i][CAND_WIDTH-1:1];
        automatic logic  flip = survivor_i[i][0];
        hard_q[i] <= hard_q[parent];
        order_q[i] <= order_q[parent];
        mag_q[i] <= mag_q[parent];
        neg_q[i] <= neg_q[parent];
        pos_q[i] <= pos_q[parent];
        rep_bit_q[i] <= flip;
        case (op_i)
          OP_RATE1: begin
            beta_q[i] <= beta_q[parent]
                         ^ (flip ? (lane_mask_t'(1) << order_q[parent][split_index_i]) : '0);
          end
          OP_SPC: begin
            beta_q[i] <= beta_q[parent]
                         ^ (flip ? ((lane_mask_t'(1) << order_q[parent][split_index_i])
                                    ^ (lane_mask_t'(1) << order_q[parent][0])) : '0);
          end
          default: beta_q[i] <= beta_q[parent];
        endcase
      end
    end
  end

  assign ptr_o = ptr_q;
  assign active_o = active_q;
  assign pm_o = pm_q;
  assign bits_o = bits_q;

  // Assertions
  plw_paths_active_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q <= list_size_i || active_q == '0)
  else $error("more active paths than the list size");

  plw_paths_commit_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_i |-> survivor_valid_i[0]
    && ((survivor_valid_i & (survivor_valid_i + 1'b1)) == '0))
  else $error("survivors not packed from index 0");

  plw_paths_one_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {init_i, load_i, commit_i, node_end_i}
  ))
  else $error("two path updates in one cycle");

endmodule
