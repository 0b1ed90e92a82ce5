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
  // Partial sums, read for g and written by a node return
  input  stage_t                                   psum_stage_i,
  input  row_t                                     psum_row_i,
  output lane_mask_t  [  LIST_MAX-1:0]             psum_row_o,
  input  logic                                     return_i,
  // Current node
  input  plw_dec_op_e                              op_i,
  input  stage_t                                   stage_i,
  input  stage_t                                   up_stage_i,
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

  localparam int unsigned WIDE = PM_WIDTH + 6;
  localparam int unsigned BIT_ROWS = (K_MAX + LANES - 1) / LANES;

  path_count_t                              active_q;
  pm_t         [LIST_MAX-1:0]               pm_q;
  path_t       [LIST_MAX-1:0][  STAGES-1:0] ptr_q;
  path_t       [LIST_MAX-1:0][  STAGES-1:0] psum_ptr_q;
  lane_mask_t  [LIST_MAX-1:0][BIT_ROWS-1:0] bits_q;
  lane_mask_t  [LIST_MAX-1:0]               beta_q;
  logic        [LIST_MAX-1:0]               rep_bit_q;
  lane_mask_t  [LIST_MAX-1:0]               hard_q;
  lane_t       [LIST_MAX-1:0][  RANKED-1:0] order_q;
  mag_t        [LIST_MAX-1:0][  RANKED-1:0] mag_q;
  sum_t        [LIST_MAX-1:0]               neg_q;
  sum_t        [LIST_MAX-1:0]               pos_q;

  function automatic pm_t clip_metric(logic signed [WIDE-1:0] value);
    if (value < 0) begin
      return '0;
    end else if (value > WIDE'(signed'((1 << PM_WIDTH) - 1))) begin
      return '1;
    end
    return pm_t'(value);
  endfunction

  // Node size masks
  lane_mask_t node_lanes;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      node_lanes[i] = (stage_i >= stage_t'(LANE_LOG2)) || (i < (1 << stage_i));
    end
  end

  // Partial-sum slots, one per path, shared through per-stage pointers
  lane_mask_t [LIST_MAX-1:0][STAGES-1:0] slot_rows;
  lane_mask_t [LIST_MAX-1:0][STAGES-1:0] psum_rows;
  lane_mask_t [LIST_MAX-1:0]             return_row;

  for (genvar p = 0; p < LIST_MAX; p++) begin : g_slot
    plw_list_dec_psum u_psum (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (return_i),
      .write_stage_i(up_stage_i),
      .write_row_i  (psum_row_i),
      .write_data_i (return_row[p]),
      .read_row_i   (psum_row_i),
      .read_data_o  (slot_rows[p])
    );
  end

  // Select each path's rows through its pointers
  always_comb begin
    for (int p = 0; p < LIST_MAX; p++) begin
      for (int s = 0; s < STAGES; s++) begin
        psum_rows[p][s] = slot_rows[psum_ptr_q[p][s]][s];
      end
      psum_row_o[p] = psum_rows[p][psum_stage_i];
    end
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

  // Return the node's beta, one row per cycle, combined with the left siblings it passes
  always_comb begin
    logic       fill;
    logic       keep_beta;
    logic       upper;
    lane_mask_t acc;
    fill = 1'b0;
    keep_beta = (op_i == OP_RATE1) || (op_i == OP_SPC);
    for (int p = 0; p < LIST_MAX; p++) begin
      fill = (op_i == OP_REP) && rep_bit_q[p];
      for (int j = 0; j < LANES; j++) begin
        acc[j] = keep_beta ? beta_q[p][j&((1<<stage_i)-1)] : fill;
        for (int u = 0; u < STAGES - 1; u++) begin
          if (u >= LANE_LOG2) begin
            upper = psum_row_i[u-LANE_LOG2];
          end else begin
            upper = ((j >> u) & 1) != 0;
          end
          if (stage_t'(u) >= stage_i && stage_t'(u) < up_stage_i && !upper) begin
            acc[j] = acc[j] ^ psum_rows[p][u][(u>=LANE_LOG2)?j : (j&((1<<u)-1))];
          end
        end
      end
      return_row[p] = acc;
    end
  end

  // Place the node's decoded bits across two rows at their first bit index
  logic       [ROW_SELECT_WIDTH-1:0]      bit_row;
  lane_mask_t [                 1:0]      bit_mask;
  lane_mask_t [        LIST_MAX-1:0][1:0] bit_data;

  always_comb begin
    lane_mask_t count_mask;
    for (int j = 0; j < LANES; j++) begin
      count_mask[j] = (LANE_LOG2 + 1)'(j) < node_bit_count_o;
    end
    bit_row  = k_start_i[LANE_LOG2+:ROW_SELECT_WIDTH];
    bit_mask = (2 * LANES)'(count_mask) << k_start_i[LANE_LOG2-1:0];
    for (int p = 0; p < LIST_MAX; p++) begin
      bit_data[p] = (2 * LANES)'(node_bits_o[p]) << k_start_i[LANE_LOG2-1:0];
    end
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

  // LLR and partial-sum pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
      psum_ptr_q <= '0;
    end else if (init_i) begin
      ptr_q <= '0;
      psum_ptr_q <= '0;
    end else if (claim_i) begin
      for (int p = 0; p < LIST_MAX; p++) begin
        ptr_q[p][claim_stage_i] <= path_t'(p);
      end
    end else if (commit_i) begin
      for (int i = 0; i < LIST_MAX; i++) begin
        ptr_q[i] <= ptr_q[survivor_i[i][CAND_WIDTH-1:1]];
        psum_ptr_q[i] <= psum_ptr_q[survivor_i[i][CAND_WIDTH-1:1]];
      end
    end else if (return_i) begin
      for (int p = 0; p < LIST_MAX; p++) begin
        psum_ptr_q[p][up_stage_i] <= path_t'(p);
      end
    end
  end

  // Decoded bits
  always_ff @(posedge clk_i) begin
    if (init_i) begin
      bits_q <= '0;
    end else if (commit_i) begin
      for (int i = 0; i < LIST_MAX; i++) begin
        bits_q[i] <= bits_q[survivor_i[i][CAND_WIDTH-1:1]];
      end
    end else if (node_end_i) begin
      for (int p = 0; p < LIST_MAX; p++) begin
        for (int w = 0; w < BIT_ROWS; w++) begin
          if (ROW_SELECT_WIDTH'(w) == bit_row) begin
            bits_q[p][w] <= (bits_q[p][w] & ~bit_mask[0]) | (bit_data[p][0] & bit_mask[0]);
          end else if (ROW_SELECT_WIDTH'(w) == bit_row + 1'b1) begin
            bits_q[p][w] <= (bits_q[p][w] & ~bit_mask[1]) | (bit_data[p][1] & bit_mask[1]);
          end
        end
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

  always_comb begin
    for (int p = 0; p < LIST_MAX; p++) begin
      bits_o[p] = info_bits_t'(bits_q[p]);
    end
  end

  // Assertions
  plw_paths_active_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q <= list_size_i || active_q == '0)
  else $error("more active paths than the list size");

  plw_paths_commit_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_i |-> survivor_valid_i[0]
    && ((survivor_valid_i & (survivor_valid_i + 1'b1)) == '0))
  else $error("survivors not packed from index 0");

  plw_paths_return_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    return_i |-> up_stage_i >= stage_i && up_stage_i < stage_t'(STAGES))
  else $error("node return below the node or past the top stage");

  plw_paths_one_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {init_i, load_i, commit_i, node_end_i}
  ))
  else $error("two path updates in one cycle");

  // Check from the second edge in reset, because a reset that is already low at power-up has
  // no falling edge in simulation and only the first edge clears the flops
  plw_paths_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> cand_valid_o == '0)
  else $error("candidate valid in reset");

endmodule
